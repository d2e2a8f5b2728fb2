module mbst_sched_window
  import mbst_pkg::*;
#(
    parameter int DEPTH = 4,
    parameter int PASS_LIMIT = 4,
    localparam int POSITION_W = $clog2(DEPTH),
    localparam int FILL_W = $clog2(DEPTH + 1),
    localparam int PASS_W = $clog2(PASS_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_clear,

    // refill from the schedule RAM
    input logic i_insert,
    input test_desc_t i_insert_desc,
    input logic [ENTRY_W-1:0] i_insert_entry,
    input logic i_insert_parity,
    input logic i_insert_bad,

    // dispatch
    input logic i_remove,
    input logic [POSITION_W-1:0] i_remove_position,

    // candidates, oldest at position 0
    output logic [DEPTH-1:0] o_valid,
    output test_desc_t [DEPTH-1:0] o_desc,
    output logic [DEPTH-1:0][ENTRY_W-1:0] o_entry,
    output logic [DEPTH-1:0] o_bad,
    output logic [DEPTH-1:0][PASS_W-1:0] o_pass_count,
    output logic [FILL_W-1:0] o_fill,
    output logic o_parity_error
);

  // window flops
  logic [DEPTH-1:0] valid_r;
  test_desc_t [DEPTH-1:0] desc_r;
  logic [DEPTH-1:0][ENTRY_W-1:0] entry_r;
  logic [DEPTH-1:0] bad_r;
  logic [DEPTH-1:0][PASS_W-1:0] pass_r;
  logic [DEPTH-1:0] parity_r;

  logic [DEPTH-1:0] valid_nxt;
  test_desc_t [DEPTH-1:0] desc_nxt;
  logic [DEPTH-1:0][ENTRY_W-1:0] entry_nxt;
  logic [DEPTH-1:0] bad_nxt;
  logic [DEPTH-1:0][PASS_W-1:0] pass_nxt;
  logic [DEPTH-1:0] parity_nxt;

  // one spare position above the top so that compaction reads an empty entry
  logic [DEPTH:0] marked_valid;
  test_desc_t [DEPTH:0] marked_desc;
  logic [DEPTH:0][ENTRY_W-1:0] marked_entry;
  logic [DEPTH:0] marked_bad;
  logic [DEPTH:0][PASS_W-1:0] marked_pass;
  logic [DEPTH:0] marked_parity;

  logic [DEPTH-1:0] mismatch;
  logic [DEPTH-1:0] mismatch_r;
  logic moved_r;
  logic [DEPTH-1:0] corrupt;
  logic [FILL_W-1:0] fill;
  logic [FILL_W-1:0] insert_position;

  // fill level
  always_comb begin
    fill = '0;
    for (int position = 0; position < DEPTH; position++) begin
      fill = fill + FILL_W'(valid_r[position]);
    end
  end

  // state parity check
  // The check is registered, so its result is dropped after a cycle in which
  // the entries moved down, and the entry is checked again in place.
  for (genvar position = 0; position < DEPTH; position++) begin : g_check
    assign mismatch[position] = valid_r[position] && !bad_r[position] &&
        ((^{desc_r[position], entry_r[position], pass_r[position]}) != parity_r[position]);
  end

  assign corrupt = moved_r ? '0 : (mismatch_r & valid_r & ~bad_r);

  // compaction and pass-over counts
  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      marked_valid[position]  = valid_r[position];
      marked_desc[position]   = desc_r[position];
      marked_entry[position]  = entry_r[position];
      marked_bad[position]    = bad_r[position] || corrupt[position];
      marked_pass[position]   = pass_r[position];
      marked_parity[position] = parity_r[position];
    end
    marked_valid[DEPTH]  = 1'b0;
    marked_desc[DEPTH]   = '0;
    marked_entry[DEPTH]  = '0;
    marked_bad[DEPTH]    = 1'b0;
    marked_pass[DEPTH]   = '0;
    marked_parity[DEPTH] = 1'b0;

    for (int position = 0; position < DEPTH; position++) begin
      if (i_remove && POSITION_W'(position) >= i_remove_position) begin
        valid_nxt[position]  = marked_valid[position+1];
        desc_nxt[position]   = marked_desc[position+1];
        entry_nxt[position]  = marked_entry[position+1];
        bad_nxt[position]    = marked_bad[position+1];
        pass_nxt[position]   = marked_pass[position+1];
        parity_nxt[position] = marked_parity[position+1];
      end else begin
        valid_nxt[position]  = marked_valid[position];
        desc_nxt[position]   = marked_desc[position];
        entry_nxt[position]  = marked_entry[position];
        bad_nxt[position]    = marked_bad[position];
        pass_nxt[position]   = marked_pass[position];
        parity_nxt[position] = marked_parity[position];
        if (i_remove && marked_valid[position] && marked_pass[position] != PASS_W'(PASS_LIMIT)) begin
          pass_nxt[position] = marked_pass[position] + PASS_W'(1);
          parity_nxt[position] = marked_parity[position] ^ (^marked_pass[position]) ^
              (^pass_nxt[position]);
        end
      end
    end

    if (i_insert) begin
      for (int position = 0; position < DEPTH; position++) begin
        if (FILL_W'(position) == insert_position) begin
          valid_nxt[position]  = 1'b1;
          desc_nxt[position]   = i_insert_desc;
          entry_nxt[position]  = i_insert_entry;
          bad_nxt[position]    = i_insert_bad;
          pass_nxt[position]   = '0;
          parity_nxt[position] = i_insert_parity;
        end
      end
    end

    if (i_clear) begin
      valid_nxt = '0;
    end
  end

  assign insert_position = fill - FILL_W'(i_remove);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r    <= '0;
      bad_r      <= '0;
      pass_r     <= '0;
      parity_r   <= '0;
      mismatch_r <= '0;
      moved_r    <= 1'b0;
    end else begin
      valid_r    <= valid_nxt;
      bad_r      <= bad_nxt;
      pass_r     <= pass_nxt;
      parity_r   <= parity_nxt;
      mismatch_r <= mismatch;
      moved_r    <= i_remove || i_clear;
    end
  end

  // descriptors are datapath and need no reset
  always_ff @(posedge i_clk) begin
    desc_r  <= desc_nxt;
    entry_r <= entry_nxt;
  end

  assign o_valid = valid_r;
  assign o_desc = desc_r;
  assign o_entry = entry_r;
  assign o_bad = bad_r;
  assign o_pass_count = pass_r;
  assign o_fill = fill;
  assign o_parity_error = |corrupt;

`ifndef SYNTHESIS
  // The simulator can show a clock edge at time zero, before the testbench
  // drives reset, so the checks wait for that first step to pass.
  logic checking;

  assign checking = i_rst_n && $time != 0;

  // entries stay packed towards position 0
  for (genvar position = 1; position < DEPTH; position++) begin : g_packed
    assert property (@(posedge i_clk) disable iff (!checking)
        valid_r[position] |-> valid_r[position-1]);
  end

  assert property (@(posedge i_clk) disable iff (!checking)
      i_insert |-> (fill - FILL_W'(i_remove)) < FILL_W'(DEPTH));

  assert property (@(posedge i_clk) disable iff (!checking) i_remove |-> valid_r[i_remove_position]);

  for (genvar position = 0; position < DEPTH; position++) begin : g_pass_limit
    assert property (@(posedge i_clk) disable iff (!checking)
        pass_r[position] <= PASS_W'(PASS_LIMIT));
  end
`endif

endmodule
