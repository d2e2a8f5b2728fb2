// The march engine behind the slot rule of the interface: a start reaches the
// engine only while its slot is idle, that is after reset or after the
// transfer of the last completion, until the next start.
module mbst_eqy_march_slot
  import mbst_pkg::*;
#(
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1,
    localparam int QUEUE_COUNT_W = $clog2(FAIL_QUEUE_DEPTH + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot
    input logic i_start_valid,
    input slot_start_t i_start,
    input logic i_abort,
    output logic o_done_valid,
    input logic i_done_ready,
    output slot_done_t o_done,

    // microcode fetch
    output logic [UCODE_ADDR_W-1:0] o_fetch_addr,
    input march_instr_t i_fetch_instr,
    input logic i_fetch_error,

    // operation stage
    output logic o_bound,
    output logic [GROUP_INDEX_W-1:0] o_group,
    output logic o_mem_en,
    output logic o_mem_we,
    output logic o_mem_rd,
    output logic o_mem_plane,
    output logic o_mem_search,
    output logic [MACRO_W-1:0] o_mem_sel,
    output logic [MEM_ADDR_WIDTH-1:0] o_mem_addr,
    output logic [MEM_ADDR_WIDTH-1:0] o_mem_rd_addr,
    output logic [MEM_DATA_WIDTH-1:0] o_mem_wdata,
    output logic o_issue_read,
    output logic o_issue_search,
    output logic o_issue_invert,
    output logic o_issue_alternate,
    output logic o_issue_expect_hit,
    output logic o_issue_expect_multi,
    output logic o_issue_uncovered,

    // compare setup and results
    output logic [1:0] o_latency,
    output logic [MEM_DATA_WIDTH-1:0] o_mask,
    input logic i_retire,
    input logic i_word_fail,
    input logic i_word_uncovered,
    input logic i_fail_valid,
    input logic [MACRO_W-1:0] i_fail_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_fail_address,
    input logic i_fail_search,
    input fail_detail_t i_fail_detail,

    // fail queue
    output logic o_end_push,
    output fail_entry_t o_end_entry,
    input logic [QUEUE_COUNT_W-1:0] i_queue_count,

    // repair response
    input logic i_repair_valid,
    input repair_rsp_t i_repair,

    output logic o_parity_fault
);

  logic busy_r;
  logic start_valid;

  assign start_valid = i_start_valid && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (start_valid) begin
      busy_r <= 1'b1;
    end else if (o_done_valid && i_done_ready) begin
      busy_r <= 1'b0;
    end
  end

  mbst_march_engine u_engine (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_valid(start_valid),
      .i_start(i_start),
      .i_abort(i_abort),
      .o_done_valid(o_done_valid),
      .i_done_ready(i_done_ready),
      .o_done(o_done),
      .o_fetch_addr(o_fetch_addr),
      .i_fetch_instr(i_fetch_instr),
      .i_fetch_error(i_fetch_error),
      .o_bound(o_bound),
      .o_group(o_group),
      .o_mem_en(o_mem_en),
      .o_mem_we(o_mem_we),
      .o_mem_rd(o_mem_rd),
      .o_mem_plane(o_mem_plane),
      .o_mem_search(o_mem_search),
      .o_mem_sel(o_mem_sel),
      .o_mem_addr(o_mem_addr),
      .o_mem_rd_addr(o_mem_rd_addr),
      .o_mem_wdata(o_mem_wdata),
      .o_issue_read(o_issue_read),
      .o_issue_search(o_issue_search),
      .o_issue_invert(o_issue_invert),
      .o_issue_alternate(o_issue_alternate),
      .o_issue_expect_hit(o_issue_expect_hit),
      .o_issue_expect_multi(o_issue_expect_multi),
      .o_issue_uncovered(o_issue_uncovered),
      .o_latency(o_latency),
      .o_mask(o_mask),
      .i_retire(i_retire),
      .i_word_fail(i_word_fail),
      .i_word_uncovered(i_word_uncovered),
      .i_fail_valid(i_fail_valid),
      .i_fail_macro(i_fail_macro),
      .i_fail_address(i_fail_address),
      .i_fail_search(i_fail_search),
      .i_fail_detail(i_fail_detail),
      .o_end_push(o_end_push),
      .o_end_entry(o_end_entry),
      .i_queue_count(i_queue_count),
      .i_repair_valid(i_repair_valid),
      .i_repair(i_repair),
      .o_parity_fault(o_parity_fault)
  );

endmodule
