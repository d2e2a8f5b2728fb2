module mbst_formal_result_queue
  import mbst_pkg::*;
#(
    parameter bit CONTRACT_ENV = 1'b1
) (
    input logic           i_clk,
    input logic           i_rst_n,
    input logic           i_push_valid,
    input result_record_t i_push_record,
    input logic           i_pop,
    input result_record_t i_token,
    input logic           i_token_pick
);

  localparam int PTR_W = $clog2(RQ_DEPTH);
  localparam logic [RQ_LEVEL_W-1:0] DEPTH = RQ_LEVEL_W'(RQ_DEPTH);

  result_record_t                  head;
  result_record_t                  next_record;
  logic           [  RQ_SEQ_W-1:0] head_seq;
  logic           [RQ_LEVEL_W-1:0] level;
  logic                            empty;
  logic                            full;

  mbst_result_queue u_dut (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_push_valid),
      .i_push_record(i_push_record),
      .i_pop        (i_pop),
      .o_head       (head),
      .o_next_record(next_record),
      .o_head_seq   (head_seq),
      .o_level      (level),
      .o_empty      (empty),
      .o_full       (full)
  );

  // reference queue
  // A pop takes the head of a non-empty queue. A push is taken when the
  // queue has room at the end of the cycle, so a full queue takes a push only
  // together with a pop.
  logic                  checking;
  logic [RQ_LEVEL_W-1:0] model_level;
  logic                  pop_taken;
  logic                  push_taken;

  assign pop_taken  = i_pop && model_level != '0;
  assign push_taken = i_push_valid && (model_level != DEPTH || pop_taken);

  // tracked token
  logic                  token_in;
  logic [RQ_LEVEL_W-1:0] ahead;
  logic                  token_head;
  logic                  token_pop;
  logic [     PTR_W-1:0] token_address;

  mbst_formal_queue_token u_token (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (push_taken),
      .i_pop           (pop_taken),
      .i_push_record   (i_push_record),
      .i_token         (i_token),
      .i_token_pick    (i_token_pick),
      .i_head          (head),
      .i_level         (level),
      .i_level_register(u_dut.level_r),
      .i_stored        (u_dut.stored_r),
      .i_read_ptr      (u_dut.read_ptr_r),
      .i_write_ptr     (u_dut.write_ptr_r),
      .i_next_record   (u_dut.next_record),
      .i_ram_head      (u_dut.u_ram.g_array.mem_r[u_dut.read_ptr_r]),
      .i_ram_token     (u_dut.u_ram.g_array.mem_r[token_address]),
      .o_checking      (checking),
      .o_model_level   (model_level),
      .o_token_in      (token_in),
      .o_ahead         (ahead),
      .o_token_head    (token_head),
      .o_token_pop     (token_pop),
      .o_token_address (token_address)
  );

  logic unused_token;

  assign unused_token = ^{token_in, ahead, token_head, next_record};

  // head sequence number, pops taken since reset
  logic [RQ_SEQ_W-1:0] model_seq;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      model_seq <= '0;
    end else if (pop_taken) begin
      model_seq <= model_seq + 1'b1;
    end
  end

  // previous cycle
  logic                  push_r;
  logic                  pop_r;
  logic                  full_r;
  logic [RQ_LEVEL_W-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r  <= 1'b0;
      pop_r   <= 1'b0;
      full_r  <= 1'b0;
      level_r <= '0;
    end else begin
      push_r  <= i_push_valid;
      pop_r   <= i_pop;
      full_r  <= full;
      level_r <= level;
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking && i_rst_n) begin
      // flags follow the level
      flags_follow_level : assert (empty == (model_level == '0) && full == (model_level == DEPTH));

      // a full queue refuses a push that comes without a pop
      full_refuses_push : assert (!(full_r && push_r && !pop_r && level != DEPTH));

      // a push and a pop in one cycle both take effect
      push_and_pop : assert (!(push_r && pop_r && level_r != '0 && level != level_r));

      // the head sequence number counts the pops
      head_seq_counts_pops : assert (head_seq == model_seq);
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, and with the contract environment the
  // scheduler never pushes into a full queue and the register block never
  // pops an empty one
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    if (CONTRACT_ENV && i_rst_n) begin
      assume (!(i_push_valid && full));
      assume (!(i_pop && empty));
    end
  end

  // reachability
  always_comb begin
    if (checking && i_rst_n) begin
      cover (token_pop && model_level == RQ_LEVEL_W'(3));
      cover (token_in && ahead == RQ_LEVEL_W'(2) && push_taken && pop_taken);
      cover (full);
      cover (full && i_push_valid && i_pop);
      cover (full && i_push_valid && !i_pop);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking);

  // flags and level steps
  flags_follow_level_a :
  assert property (empty == (model_level == '0) && full == (model_level == DEPTH));
  full_refuses_push_a :
  assert property (full && i_push_valid && !i_pop |=> level == DEPTH);
  push_and_pop_a :
  assert property (i_push_valid && i_pop && !empty |=> $stable(level));
  head_seq_counts_pops_a :
  assert property (head_seq == model_seq);
`endif

endmodule
