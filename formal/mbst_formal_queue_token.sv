module mbst_formal_queue_token
  import mbst_pkg::*;
#(
    localparam int PTR_W = $clog2(RQ_DEPTH)
) (
    input  logic                            i_clk,
    input  logic                            i_rst_n,
    input  logic                            i_push,
    input  logic                            i_pop,
    input  result_record_t                  i_push_record,
    input  result_record_t                  i_token,
    input  logic                            i_token_pick,
    input  result_record_t                  i_head,
    input  logic           [RQ_LEVEL_W-1:0] i_level,
    input  logic           [RQ_LEVEL_W-1:0] i_level_register,
    input  logic           [RQ_LEVEL_W-1:0] i_stored,
    input  logic           [     PTR_W-1:0] i_read_ptr,
    input  logic           [     PTR_W-1:0] i_write_ptr,
    input  result_record_t                  i_next_record,
    input  result_record_t                  i_ram_head,
    input  result_record_t                  i_ram_token,
    output logic                            o_checking,
    output logic           [RQ_LEVEL_W-1:0] o_model_level,
    output logic                            o_token_in,
    output logic           [RQ_LEVEL_W-1:0] o_ahead,
    output logic                            o_token_head,
    output logic                            o_token_pop,
    output logic           [     PTR_W-1:0] o_token_address
);

  localparam logic [RQ_LEVEL_W-1:0] DEPTH = RQ_LEVEL_W'(RQ_DEPTH);

  // reference queue
  // i_push and i_pop are the push and pop the queue takes, as the harness
  // models them.
  logic                  checking_r;
  logic [RQ_LEVEL_W-1:0] model_level_r;
  logic [RQ_LEVEL_W-1:0] model_level_nxt;

  assign model_level_nxt = model_level_r + RQ_LEVEL_W'(i_push) - RQ_LEVEL_W'(i_pop);

  // tracked token
  // The first push taken with i_token_pick high carries i_token. ahead_r
  // counts the records in front of it, so it must be the head when ahead_r
  // is zero and must leave with the pop taken at that point.
  logic                  token_in_r;
  logic                  token_out_r;
  logic [RQ_LEVEL_W-1:0] ahead_r;
  logic                  token_push;
  logic                  token_pop;
  logic                  token_head;

  assign token_push = i_push && i_token_pick && !token_in_r && !token_out_r;
  assign token_head = token_in_r && ahead_r == '0;
  assign token_pop  = token_head && i_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r    <= 1'b0;
      model_level_r <= '0;
      token_in_r    <= 1'b0;
      token_out_r   <= 1'b0;
      ahead_r       <= '0;
    end else begin
      checking_r    <= 1'b1;
      model_level_r <= model_level_nxt;
      if (token_push) begin
        token_in_r <= 1'b1;
        ahead_r    <= model_level_r - RQ_LEVEL_W'(i_pop);
      end else if (token_pop) begin
        token_in_r  <= 1'b0;
        token_out_r <= 1'b1;
      end else if (token_in_r && i_pop) begin
        ahead_r <= ahead_r - RQ_LEVEL_W'(1);
      end
    end
  end

  assign o_checking      = checking_r;
  assign o_model_level   = model_level_r;
  assign o_token_in      = token_in_r;
  assign o_ahead         = ahead_r;
  assign o_token_head    = token_head;
  assign o_token_pop     = token_pop;
  assign o_token_address = i_read_ptr + PTR_W'(ahead_r - RQ_LEVEL_W'(1));

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // level equals pushes minus pops
      level_counts : assert (i_level == model_level_r);

      // nothing lost, duplicated or reordered
      token_at_head : assert (!(token_head && i_head != i_token));
    end
  end

`ifdef FORMAL
  result_record_t token_value_r;

  always_ff @(posedge i_clk) begin
    token_value_r <= i_token;
  end

  // environment, the token value fixed and carried by the push that picks it
  always_comb begin
    if (checking_r) begin
      assume (i_token == token_value_r);
    end
    if (i_token_pick) begin
      assume (i_push_record == i_token);
    end
  end

  // induction helpers, the queue state against the reference
  always_comb begin
    if (checking_r && i_rst_n) begin
      level_register : assert (i_level_register == model_level_r);
      level_bound : assert (model_level_r <= DEPTH);
      stored_split : assert (i_stored == model_level_r - RQ_LEVEL_W'(model_level_r != '0));
      pointers_apart : assert (i_write_ptr == i_read_ptr + PTR_W'(i_stored));
      if (i_stored != '0) begin
        prefetch_matches : assert (i_next_record == i_ram_head);
      end
      if (token_in_r) begin
        token_inside : assert (ahead_r < model_level_r);
        if (ahead_r != '0) begin
          token_stored : assert (i_ram_token == i_token);
        end
      end
      token_once : assert (!(token_in_r && token_out_r));
    end
  end
`else
  // queue state only the proof reads
  logic unused_state;

  assign unused_state = ^{
    i_push_record,
    i_token_pick,
    i_level_register,
    i_stored,
    i_write_ptr,
    i_next_record,
    i_ram_head,
    i_ram_token
  };

  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // level and head
  level_counts_a :
  assert property (i_level == model_level_r);
  token_at_head_a :
  assert property (token_head |-> i_head == i_token);
`endif

endmodule
