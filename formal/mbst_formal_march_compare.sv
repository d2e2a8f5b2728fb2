module mbst_formal_march_compare
  import mbst_pkg::*;
#(
    parameter int MEM_ADDR_WIDTH = 3,
    parameter int MEM_DATA_WIDTH = 16
) (
    input logic i_clk,
    input logic i_rst_n,

    // test setup
    input logic [1:0] i_latency,
    input logic [MEM_DATA_WIDTH-1:0] i_mask,

    // issued operation
    input logic i_issue_read,
    input logic i_issue_search,
    input logic i_issue_invert,
    input logic i_issue_alternate,
    input logic i_issue_expect_hit,
    input logic i_issue_expect_multi,
    input logic i_issue_uncovered,
    input logic [MACRO_W-1:0] i_issue_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_issue_address,

    // returned data and search result
    input logic [MEM_DATA_WIDTH-1:0] i_rdata,
    input logic i_hit,
    input logic i_multi_hit,
    input logic [MEM_ADDR_WIDTH-1:0] i_hit_index
);

  // an operation issued in cycle c is compared in cycle c + latency + 3
  localparam int HISTORY = 7;

  logic retire;
  logic push;
  fail_entry_t push_entry;
  logic fail_valid;
  logic [MACRO_W-1:0] fail_macro;
  logic [MEM_ADDR_WIDTH-1:0] fail_address;
  logic fail_search;
  fail_detail_t fail_detail;

  mbst_march_compare #(
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH)
  ) u_compare (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_latency(i_latency),
      .i_mask(i_mask),
      .i_issue_read(i_issue_read),
      .i_issue_search(i_issue_search),
      .i_issue_invert(i_issue_invert),
      .i_issue_alternate(i_issue_alternate),
      .i_issue_expect_hit(i_issue_expect_hit),
      .i_issue_expect_multi(i_issue_expect_multi),
      .i_issue_uncovered(i_issue_uncovered),
      .i_issue_macro(i_issue_macro),
      .i_issue_address(i_issue_address),
      .i_rdata(i_rdata),
      .i_hit(i_hit),
      .i_multi_hit(i_multi_hit),
      .i_hit_index(i_hit_index),
      .o_retire(retire),
      .o_push(push),
      .o_push_entry(push_entry),
      .o_fail_valid(fail_valid),
      .o_fail_macro(fail_macro),
      .o_fail_address(fail_address),
      .o_fail_search(fail_search),
      .o_fail_detail(fail_detail)
  );

  // reference: every issued operation with its expectation, by age
  typedef struct packed {
    logic read;
    logic search;
    logic invert;
    logic alternate;
    logic expect_hit;
    logic expect_multi;
    logic [MACRO_W-1:0] macro;
    logic [MEM_ADDR_WIDTH-1:0] address;
  } issued_t;

  issued_t history_r[HISTORY];
  issued_t due;
  logic [MEM_DATA_WIDTH-1:0] rdata_r;
  logic hit_r;
  logic multi_hit_r;
  logic [MEM_ADDR_WIDTH-1:0] hit_index_r;
  logic [MEM_DATA_WIDTH-1:0] odd_bits;
  logic [MEM_DATA_WIDTH-1:0] expected;
  logic search_fail;
  logic read_fail;
  logic in_flight;
  logic checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int age = 0; age < HISTORY; age++) begin
        history_r[age].read   <= 1'b0;
        history_r[age].search <= 1'b0;
      end
    end else begin
      history_r[0].read   <= i_issue_read;
      history_r[0].search <= i_issue_search;
      for (int age = 1; age < HISTORY; age++) begin
        history_r[age].read   <= history_r[age-1].read;
        history_r[age].search <= history_r[age-1].search;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    history_r[0].invert <= i_issue_invert;
    history_r[0].alternate <= i_issue_alternate;
    history_r[0].expect_hit <= i_issue_expect_hit;
    history_r[0].expect_multi <= i_issue_expect_multi;
    history_r[0].macro <= i_issue_macro;
    history_r[0].address <= i_issue_address;
    for (int age = 1; age < HISTORY; age++) begin
      history_r[age].invert <= history_r[age-1].invert;
      history_r[age].alternate <= history_r[age-1].alternate;
      history_r[age].expect_hit <= history_r[age-1].expect_hit;
      history_r[age].expect_multi <= history_r[age-1].expect_multi;
      history_r[age].macro <= history_r[age-1].macro;
      history_r[age].address <= history_r[age-1].address;
    end
  end

  // the result returned in the cycle before the compare, at issue + latency + 2
  always_ff @(posedge i_clk) begin
    rdata_r <= i_rdata;
    hit_r <= i_hit;
    multi_hit_r <= i_multi_hit;
    hit_index_r <= i_hit_index;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
    end
  end

  // history_r[k] holds the operation issued k + 1 cycles ago
  assign due = history_r[32'(i_latency)+2];

  always_comb begin
    for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
      odd_bits[bit_index] = bit_index % 2 == 1;
    end
  end

  assign expected  = (odd_bits & {MEM_DATA_WIDTH{due.alternate}}) ^ {MEM_DATA_WIDTH{due.invert}};
  assign read_fail = ((rdata_r ^ expected) & i_mask) != '0;

  always_comb begin
    if (due.expect_hit) begin
      search_fail = !hit_r || (hit_index_r != due.address) || (multi_hit_r != due.expect_multi);
    end else begin
      search_fail = hit_r || multi_hit_r;
    end
  end

  always_comb begin
    in_flight = 1'b0;
    for (int age = 0; age < HISTORY; age++) begin
      in_flight = in_flight || history_r[age].read || history_r[age].search;
    end
  end

  // the fail encoding stage follows the push
  logic push_r;
  fail_entry_t push_entry_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      push_r <= 1'b0;
    end else begin
      push_r <= push;
    end
  end

  always_ff @(posedge i_clk) begin
    push_entry_r <= push_entry;
  end

  // properties
  always_comb begin
    if (checking_r && i_rst_n) begin
      search_at_latency : assert (push_entry.search == due.search);
      retire_at_latency : assert (retire == (due.read || due.search));
      search_outcome : assert (!due.search || (push == search_fail));
      read_outcome : assert (!due.read || (push == read_fail));
      search_result_kept :
      assert (!due.search || (push_entry.bits[15:0] == 16'({
        2'b00, hit_index_r, multi_hit_r, hit_r
      })));
      fail_follows_push : assert (fail_valid == push_r);
      search_detail_kept :
      assert (!(fail_valid && push_entry_r.search) || (fail_search
          && (16'(fail_detail.search) == push_entry_r.bits[15:0])
          && (12'(fail_address) == push_entry_r.address)));
      search_address_kept :
      assert (!due.search || ((push_entry.address == 12'(due.address))
          && (push_entry.macro == due.macro)));
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, one kind of operation at a time, and a read
  // latency of 1 to 3 and a data mask that change only while nothing is in
  // flight, as the engine sets both at a test start after the last run drained
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    assume (!(i_issue_read && i_issue_search));
    assume (i_latency != 2'd0);
  end

  logic [1:0] latency_r;
  logic [MEM_DATA_WIDTH-1:0] mask_r;

  always_ff @(posedge i_clk) begin
    latency_r <= i_latency;
    mask_r <= i_mask;
  end

  always_comb begin
    if (!initial_r && in_flight) begin
      assume (i_latency == latency_r);
      assume (i_mask == mask_r);
    end
  end

  // induction helpers: the compare delay line matches the reference
  always_comb begin
    if (checking_r && i_rst_n) begin
      for (int age = 0; age < 5; age++) begin
        assert (u_compare.delay_r[age].read == history_r[age].read);
        assert (u_compare.delay_r[age].search == history_r[age].search);
      end
    end
  end

  // reachability: a passing and a failing search at each latency
  always_comb begin
    if (checking_r && i_rst_n) begin
      search_pass_1 : cover (i_latency == 2'd1 && due.search && due.expect_hit && !push);
      search_pass_2 : cover (i_latency == 2'd2 && due.search && due.expect_hit && !push);
      search_pass_3 : cover (i_latency == 2'd3 && due.search && due.expect_hit && !push);
      search_fail_1 : cover (i_latency == 2'd1 && due.search && push);
      search_fail_2 : cover (i_latency == 2'd2 && due.search && push);
      search_fail_3 : cover (i_latency == 2'd3 && due.search && push);
      miss_pass : cover (due.search && !due.expect_hit && !push);
      read_fail_seen : cover (due.read && push);
      search_detail_seen : cover (fail_valid && fail_search);
    end
  end
`endif

endmodule
