module mbst_result_queue
  import mbst_pkg::*;
(
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_push_valid,
    input  result_record_t                  i_push_record,
    input  logic                            i_pop,
    output result_record_t                  o_head,
    output result_record_t                  o_next_record,
    output logic           [  RQ_SEQ_W-1:0] o_head_seq,
    output logic           [RQ_LEVEL_W-1:0] o_level,
    output logic                            o_empty,
    output logic                            o_full
);

  localparam int PTR_W = $clog2(RQ_DEPTH);
  localparam int RECORD_W = $bits(result_record_t);

  // state
  result_record_t                  head_r;
  logic           [RQ_LEVEL_W-1:0] level_r;
  logic           [RQ_LEVEL_W-1:0] stored_r;
  logic           [     PTR_W-1:0] write_ptr_r;
  logic           [     PTR_W-1:0] read_ptr_r;
  logic                            forward_r;
  result_record_t                  forward_record_r;
  logic                            empty_r;
  logic                            full_r;
  logic           [  RQ_SEQ_W-1:0] head_seq_r;

  logic                            pop;
  logic                            push;
  logic                            head_from_push;
  logic                            head_from_ram;
  logic                            ram_write;
  logic                            ram_read;
  logic           [RQ_LEVEL_W-1:0] level_nxt;
  logic           [RQ_LEVEL_W-1:0] stored_nxt;
  logic           [     PTR_W-1:0] write_ptr_nxt;
  logic           [     PTR_W-1:0] read_ptr_nxt;
  logic                            forward_nxt;
  logic           [  RECORD_W-1:0] ram_rdata;
  result_record_t                  next_record;

  // push and pop
  // The head register holds the oldest record and the RAM the rest. A push
  // goes straight to the head when the head is free at the end of the cycle,
  // so the RAM never holds a record while the head is empty.
  assign pop            = i_pop && !empty_r;
  assign push           = i_push_valid && (!full_r || pop);
  assign head_from_push = push && (empty_r || (pop && stored_r == '0));
  assign head_from_ram  = pop && stored_r != '0;
  assign ram_write      = push && !head_from_push;

  always_comb begin
    level_nxt = level_r;
    if (push && !pop) begin
      level_nxt = level_r + RQ_LEVEL_W'(1);
    end else if (pop && !push) begin
      level_nxt = level_r - RQ_LEVEL_W'(1);
    end
  end

  always_comb begin
    stored_nxt = stored_r;
    if (ram_write && !head_from_ram) begin
      stored_nxt = stored_r + RQ_LEVEL_W'(1);
    end else if (head_from_ram && !ram_write) begin
      stored_nxt = stored_r - RQ_LEVEL_W'(1);
    end
  end

  assign write_ptr_nxt = write_ptr_r + PTR_W'(ram_write);
  assign read_ptr_nxt  = read_ptr_r + PTR_W'(head_from_ram);

  // head prefetch
  // The RAM reads the oldest stored word every cycle, so the next record is
  // ready when the head is popped. A word written in the cycle it is read
  // comes back old from the RAM and is taken from the forward register.
  assign ram_read      = stored_nxt != '0;
  assign forward_nxt   = ram_write && write_ptr_r == read_ptr_nxt;
  assign next_record   = forward_r ? forward_record_r : result_record_t'(ram_rdata);

  mbst_ram_1r1w #(
      .WIDTH(RECORD_W),
      .DEPTH(RQ_DEPTH)
  ) u_ram (
      .i_clk  (i_clk),
      .i_we   (ram_write),
      .i_waddr(write_ptr_r),
      .i_wdata(i_push_record),
      .i_re   (ram_read),
      .i_raddr(read_ptr_nxt),
      .o_rdata(ram_rdata)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r     <= '0;
      stored_r    <= '0;
      write_ptr_r <= '0;
      read_ptr_r  <= '0;
      forward_r   <= 1'b0;
      empty_r     <= 1'b1;
      full_r      <= 1'b0;
      head_seq_r  <= '0;
    end else begin
      level_r     <= level_nxt;
      stored_r    <= stored_nxt;
      write_ptr_r <= write_ptr_nxt;
      read_ptr_r  <= read_ptr_nxt;
      forward_r   <= forward_nxt;
      empty_r     <= level_nxt == '0;
      full_r      <= level_nxt == RQ_LEVEL_W'(RQ_DEPTH);
      head_seq_r  <= head_seq_r + RQ_SEQ_W'(pop);
    end
  end

  // record data
  always_ff @(posedge i_clk) begin
    if (head_from_push) begin
      head_r <= i_push_record;
    end else if (head_from_ram) begin
      head_r <= next_record;
    end
    if (forward_nxt) begin
      forward_record_r <= i_push_record;
    end
  end

  // the record behind the head is valid while the level is above 1
  assign o_head        = head_r;
  assign o_next_record = next_record;
  assign o_head_seq    = head_seq_r;
  assign o_level       = level_r;
  assign o_empty       = empty_r;
  assign o_full        = full_r;

`ifndef SYNTHESIS
  // the scheduler reserves a slot before every push
  push_not_full_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_push_valid |-> !full_r);

  pop_not_empty_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_pop |-> !empty_r);

  level_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) level_r <= RQ_LEVEL_W'(RQ_DEPTH));

  level_split_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   level_r == stored_r + RQ_LEVEL_W'(!empty_r));

  flags_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   empty_r == (level_r == '0) && full_r == (level_r == RQ_LEVEL_W'(RQ_DEPTH)));

  pointers_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_ptr_r == read_ptr_r + PTR_W'(stored_r));
`endif

endmodule
