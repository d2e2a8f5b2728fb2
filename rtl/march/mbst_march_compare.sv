module mbst_march_compare #(
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // test setup
    input logic [1:0] i_latency,
    input logic [MEM_DATA_WIDTH-1:0] i_mask,

    // issued operation, engine output stage
    input logic i_issue_read,
    input logic i_issue_search,
    input logic i_issue_invert,
    input logic i_issue_alternate,
    input logic i_issue_expect_hit,
    input logic i_issue_expect_multi,
    input logic i_issue_uncovered,
    input logic [mbst_pkg::MACRO_W-1:0] i_issue_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_issue_address,

    // read data and search result, crossbar return stage
    input logic [MEM_DATA_WIDTH-1:0] i_rdata,
    input logic i_hit,
    input logic i_multi_hit,
    input logic [MEM_ADDR_WIDTH-1:0] i_hit_index,

    // compare stage
    output logic o_retire,
    output logic o_push,
    output mbst_pkg::fail_entry_t o_push_entry,

    // fail encoding stage
    output logic o_fail_valid,
    output logic [mbst_pkg::MACRO_W-1:0] o_fail_macro,
    output logic [MEM_ADDR_WIDTH-1:0] o_fail_address,
    output logic o_fail_search,
    output mbst_pkg::fail_detail_t o_fail_detail
);

  import mbst_pkg::*;

  // The read data of an operation issued in cycle c is in i_rdata in cycle
  // c + latency + 2: one cycle for each crossbar stage plus the collar.
  localparam int DELAY = 5;

  // masks of the bit positions whose index has bit k set
  function automatic logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] index_masks();
    logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] masks;
    for (int k = 0; k < BIT_W; k++) begin
      for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
        masks[k][bit_index] = ((bit_index >> k) & 1) == 1;
      end
    end
    return masks;
  endfunction

  localparam logic [BIT_W-1:0][MEM_DATA_WIDTH-1:0] INDEX_MASKS = index_masks();
  localparam logic [MEM_DATA_WIDTH-1:0] ODD_BITS = INDEX_MASKS[0];

  // lowest set bit: parallel prefix OR, then the one-hot position encoded
  function automatic logic [BIT_W-1:0] lowest_set(input logic [MEM_DATA_WIDTH-1:0] bits);
    logic [MEM_DATA_WIDTH-1:0] prefix;
    logic [MEM_DATA_WIDTH-1:0] onehot;
    logic [BIT_W-1:0] index;
    prefix = bits;
    for (int shift = 1; shift < MEM_DATA_WIDTH; shift = shift * 2) begin
      prefix = prefix | (prefix << shift);
    end
    onehot = bits & ~(prefix << 1);
    for (int k = 0; k < BIT_W; k++) begin
      index[k] = |(onehot & INDEX_MASKS[k]);
    end
    return index;
  endfunction

  typedef struct packed {
    logic read;
    logic search;
    logic invert;
    logic alternate;
    logic expect_hit;
    logic expect_multi;
    logic uncovered;
    logic [MACRO_W-1:0] macro;
    logic [MEM_ADDR_WIDTH-1:0] address;
  } pending_t;

  pending_t delay_r[DELAY];
  pending_t tap;
  logic [MEM_DATA_WIDTH-1:0] expected;
  logic search_fail;
  logic compare_read_r;
  logic compare_search_r;
  logic [MEM_DATA_WIDTH-1:0] compare_bits_r;
  logic search_fail_r;
  search_result_t result_r;
  logic compare_uncovered_r;
  logic [MACRO_W-1:0] compare_macro_r;
  logic [MEM_ADDR_WIDTH-1:0] compare_address_r;
  logic compare_fail;
  logic [BIT_W-1:0] low_bit;
  logic [BIT_COUNT_W-1:0] bit_count;
  logic encode_valid_r;
  logic encode_search_r;
  logic [MACRO_W-1:0] encode_macro_r;
  logic [MEM_ADDR_WIDTH-1:0] encode_address_r;
  fail_detail_t encode_detail_r;

  // delay line
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < DELAY; stage++) begin
        delay_r[stage].read   <= 1'b0;
        delay_r[stage].search <= 1'b0;
      end
    end else begin
      delay_r[0].read   <= i_issue_read;
      delay_r[0].search <= i_issue_search;
      for (int stage = 1; stage < DELAY; stage++) begin
        delay_r[stage].read   <= delay_r[stage-1].read;
        delay_r[stage].search <= delay_r[stage-1].search;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    delay_r[0].invert       <= i_issue_invert;
    delay_r[0].alternate    <= i_issue_alternate;
    delay_r[0].expect_hit   <= i_issue_expect_hit;
    delay_r[0].expect_multi <= i_issue_expect_multi;
    delay_r[0].uncovered    <= i_issue_uncovered;
    delay_r[0].macro        <= i_issue_macro;
    delay_r[0].address      <= i_issue_address;
    for (int stage = 1; stage < DELAY; stage++) begin
      delay_r[stage].invert       <= delay_r[stage-1].invert;
      delay_r[stage].alternate    <= delay_r[stage-1].alternate;
      delay_r[stage].expect_hit   <= delay_r[stage-1].expect_hit;
      delay_r[stage].expect_multi <= delay_r[stage-1].expect_multi;
      delay_r[stage].uncovered    <= delay_r[stage-1].uncovered;
      delay_r[stage].macro        <= delay_r[stage-1].macro;
      delay_r[stage].address      <= delay_r[stage-1].address;
    end
  end

  assign tap = delay_r[{1'b0, i_latency}+3'd1];

  // expected data
  assign expected = (ODD_BITS & {MEM_DATA_WIDTH{tap.alternate}}) ^ {MEM_DATA_WIDTH{tap.invert}};

  // expected search result
  always_comb begin
    if (tap.expect_hit) begin
      search_fail = !i_hit || i_hit_index != tap.address || i_multi_hit != tap.expect_multi;
    end else begin
      search_fail = i_hit || i_multi_hit;
    end
  end

  // compare stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      compare_read_r   <= 1'b0;
      compare_search_r <= 1'b0;
    end else begin
      compare_read_r   <= tap.read;
      compare_search_r <= tap.search;
    end
  end

  always_ff @(posedge i_clk) begin
    compare_bits_r <= (i_rdata ^ expected) & i_mask;
    search_fail_r <= search_fail;
    result_r.reserved <= '0;
    result_r.index <= $bits(result_r.index)'(i_hit_index);
    result_r.multi_hit <= i_multi_hit;
    result_r.hit <= i_hit;
    compare_uncovered_r <= tap.uncovered;
    compare_macro_r <= tap.macro;
    compare_address_r <= tap.address;
  end

  assign compare_fail = compare_search_r ? search_fail_r : |compare_bits_r;
  assign o_retire = compare_read_r || compare_search_r;
  assign o_push = o_retire && compare_fail;

  always_comb begin
    o_push_entry = '0;
    o_push_entry.kind = FAIL_WORD;
    o_push_entry.macro = compare_macro_r;
    o_push_entry.address = $bits(o_push_entry.address)'(compare_address_r);
    o_push_entry.search = compare_search_r;
    o_push_entry.uncovered = compare_uncovered_r;
    if (compare_search_r) begin
      o_push_entry.bits = MEM_DATA_WIDTH'(result_r);
    end else begin
      o_push_entry.bits = compare_bits_r;
    end
  end

  // fail encoding
  assign low_bit   = lowest_set(compare_bits_r);
  assign bit_count = BIT_COUNT_W'($countones(compare_bits_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      encode_valid_r <= 1'b0;
    end else begin
      encode_valid_r <= o_push;
    end
  end

  always_ff @(posedge i_clk) begin
    encode_search_r  <= compare_search_r;
    encode_macro_r   <= compare_macro_r;
    encode_address_r <= compare_address_r;
    if (compare_search_r) begin
      encode_detail_r.search <= result_r;
    end else begin
      encode_detail_r.read.low_bit   <= low_bit;
      encode_detail_r.read.fail_bits <= bit_count;
    end
  end

  assign o_fail_valid   = encode_valid_r;
  assign o_fail_macro   = encode_macro_r;
  assign o_fail_address = encode_address_r;
  assign o_fail_search  = encode_search_r;
  assign o_fail_detail  = encode_detail_r;

`ifndef SYNTHESIS
  // search results are taken only at the read latency
  a_search_at_latency :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    compare_search_r |-> (i_latency == 2'd1 && $past(
      i_issue_search, 4
  )) || (i_latency == 2'd2 && $past(
      i_issue_search, 5
  )) || (i_latency == 2'd3 && $past(
      i_issue_search, 6
  )))
  else $error("mbst_march_compare: search result compared away from its latency");

  // A reset clears the delay line, so a search is followed only once the
  // line has run without reset for its whole latency.
  logic [2:0] settled_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      settled_r <= '0;
    end else if (settled_r != 3'd7) begin
      settled_r <= settled_r + 1'b1;
    end
  end

  a_search_compared :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    settled_r > 3'({1'b0, i_latency} + 3'd2) && ((i_latency == 2'd1 && $past(
      i_issue_search, 4
  )) || (i_latency == 2'd2 && $past(
      i_issue_search, 5
  )) || (i_latency == 2'd3 && $past(
      i_issue_search, 6
  ))) |-> compare_search_r)
  else $error("mbst_march_compare: search issued but not compared at its latency");

  a_one_kind :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(i_issue_read && i_issue_search))
  else $error("mbst_march_compare: read and search issued together");
`endif

endmodule
