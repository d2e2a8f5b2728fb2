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
      .o_level      (level),
      .o_empty      (empty),
      .o_full       (full)
  );

  // reference queue
  // A pop takes the head of a non-empty queue. A push is taken when the
  // queue has room at the end of the cycle, so a full queue takes a push only
  // together with a pop.
  logic                  checking_r;
  logic [RQ_LEVEL_W-1:0] model_level_r;
  logic                  pop_taken;
  logic                  push_taken;
  logic [RQ_LEVEL_W-1:0] model_level_nxt;

  assign pop_taken = i_pop && model_level_r != '0;
  assign push_taken = i_push_valid && (model_level_r != DEPTH || pop_taken);
  assign model_level_nxt = model_level_r + RQ_LEVEL_W'(push_taken) - RQ_LEVEL_W'(pop_taken);

  // tracked token
  // The first push taken with i_token_pick high carries i_token. ahead_r
  // counts the records in front of it, so it must be the head when
  // ahead_r is zero and must leave with the pop taken at that point.
  logic                  token_in_r;
  logic                  token_out_r;
  logic [RQ_LEVEL_W-1:0] ahead_r;
  logic                  token_push;
  logic                  token_pop;

  assign token_push = push_taken && i_token_pick && !token_in_r && !token_out_r;
  assign token_pop  = token_in_r && pop_taken && ahead_r == '0;

  // previous cycle
  logic                  push_r;
  logic                  pop_r;
  logic                  full_r;
  logic [RQ_LEVEL_W-1:0] level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r    <= 1'b0;
      model_level_r <= '0;
      token_in_r    <= 1'b0;
      token_out_r   <= 1'b0;
      ahead_r       <= '0;
      push_r        <= 1'b0;
      pop_r         <= 1'b0;
      full_r        <= 1'b0;
      level_r       <= '0;
    end else begin
      checking_r    <= 1'b1;
      model_level_r <= model_level_nxt;
      push_r        <= i_push_valid;
      pop_r         <= i_pop;
      full_r        <= full;
      level_r       <= level;
      if (token_push) begin
        token_in_r <= 1'b1;
        ahead_r    <= model_level_r - RQ_LEVEL_W'(pop_taken);
      end else if (token_pop) begin
        token_in_r  <= 1'b0;
        token_out_r <= 1'b1;
      end else if (token_in_r && pop_taken) begin
        ahead_r <= ahead_r - RQ_LEVEL_W'(1);
      end
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // level equals pushes minus pops
      level_counts : assert (level == model_level_r);
      flags_follow_level :
      assert (empty == (model_level_r == '0) && full == (model_level_r == DEPTH));

      // nothing lost, duplicated or reordered
      token_at_head : assert (!(token_in_r && ahead_r == '0 && head != i_token));

      // a full queue refuses a push that comes without a pop
      full_refuses_push : assert (!(full_r && push_r && !pop_r && level != DEPTH));

      // a push and a pop in one cycle both take effect
      push_and_pop : assert (!(push_r && pop_r && level_r != '0 && level != level_r));
    end
  end

`ifdef FORMAL
  logic           initial_r = 1'b1;
  result_record_t token_value_r;

  always_ff @(posedge i_clk) begin
    initial_r     <= 1'b0;
    token_value_r <= i_token;
  end

  // environment: reset first, the token value fixed, and with the contract
  // environment the scheduler never pushes into a full queue and the register
  // block never pops an empty one
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    if (checking_r) begin
      assume (i_token == token_value_r);
    end
    if (i_token_pick) begin
      assume (i_push_record == i_token);
    end
    if (CONTRACT_ENV && i_rst_n) begin
      assume (!(i_push_valid && full));
      assume (!(i_pop && empty));
    end
  end

  // induction helpers, the queue state against the reference
  logic [PTR_W-1:0] token_address;

  assign token_address = u_dut.read_ptr_r + PTR_W'(ahead_r - RQ_LEVEL_W'(1));

  always_comb begin
    if (checking_r && i_rst_n) begin
      level_register : assert (u_dut.level_r == model_level_r);
      level_bound : assert (model_level_r <= DEPTH);
      stored_split : assert (u_dut.stored_r == model_level_r - RQ_LEVEL_W'(model_level_r != '0));
      pointers_apart : assert (u_dut.write_ptr_r == u_dut.read_ptr_r + PTR_W'(u_dut.stored_r));
      if (u_dut.stored_r != '0) begin
        prefetch_matches :
        assert (u_dut.next_record == u_dut.u_ram.g_array.mem_r[u_dut.read_ptr_r]);
      end
      if (token_in_r) begin
        token_inside : assert (ahead_r < model_level_r);
        if (ahead_r != '0) begin
          token_stored : assert (u_dut.u_ram.g_array.mem_r[token_address] == i_token);
        end
      end
      token_once : assert (!(token_in_r && token_out_r));
    end
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (token_pop && ahead_r == '0 && model_level_r == RQ_LEVEL_W'(3));
      cover (token_in_r && ahead_r == RQ_LEVEL_W'(2) && push_taken && pop_taken);
      cover (full);
      cover (full && i_push_valid && i_pop);
      cover (full && i_push_valid && !i_pop);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // level and order
  level_counts_a :
  assert property (level == model_level_r);
  flags_follow_level_a :
  assert property (empty == (model_level_r == '0) && full == (model_level_r == DEPTH));
  token_at_head_a :
  assert property (token_in_r && ahead_r == '0 |-> head == i_token);
  full_refuses_push_a :
  assert property (full && i_push_valid && !i_pop |=> level == DEPTH);
  push_and_pop_a :
  assert property (i_push_valid && i_pop && !empty |=> $stable(level));
`endif

endmodule
