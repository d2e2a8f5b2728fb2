module mbst_march #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int NUM_ENGINES = mbst_pkg::NUM_ENGINES,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter logic [mbst_pkg::MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT
) (
    input logic i_clk,
    input logic i_rst_n,

    // slots
    input logic [NUM_ENGINES-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    input logic [NUM_ENGINES-1:0] i_abort,
    output logic [NUM_ENGINES-1:0] o_done_valid,
    input logic [NUM_ENGINES-1:0] i_done_ready,
    output mbst_pkg::slot_done_t [NUM_ENGINES-1:0] o_done,

    // microcode load
    input logic i_ucode_write,
    input logic [mbst_pkg::UCODE_ADDR_W-1:0] i_ucode_write_addr,
    input mbst_pkg::march_instr_t i_ucode_write_data,

    // memory groups
    output logic [NUM_GROUPS-1:0] o_mem_test,
    output logic [NUM_GROUPS-1:0] o_mem_en,
    output logic [NUM_GROUPS-1:0] o_mem_we,
    output logic [NUM_GROUPS-1:0][mbst_pkg::MACRO_W-1:0] o_mem_sel,
    output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_addr,
    output logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata,
    input logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata,
    output logic [NUM_GROUPS-1:0] o_mem_rd,
    output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_rd_addr,
    output logic [NUM_GROUPS-1:0] o_mem_plane,
    output logic [NUM_GROUPS-1:0] o_mem_search,
    input logic [NUM_GROUPS-1:0] i_mem_hit,
    input logic [NUM_GROUPS-1:0] i_mem_multi_hit,
    input logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] i_mem_hit_index,

    // fail stream to repair
    output logic [NUM_ENGINES-1:0] o_fail_valid,
    input logic [NUM_ENGINES-1:0] i_fail_ready,
    output mbst_pkg::fail_entry_t [NUM_ENGINES-1:0] o_fail,
    input logic [NUM_ENGINES-1:0] i_repair_valid,
    input mbst_pkg::repair_rsp_t [NUM_ENGINES-1:0] i_repair,

    output mbst_pkg::fault_vec_t o_fault_events
);

  import mbst_pkg::*;

  localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1;
  localparam int QUEUE_CAPACITY = FAIL_QUEUE_DEPTH;
  localparam int QUEUE_COUNT_W = $clog2(QUEUE_CAPACITY + 1);
  localparam int FAIL_ENTRY_W = $bits(fail_entry_t);

  // microcode store, even parity per word
  logic [UCODE_DEPTH-1:0][INSTR_W:0] store_r;

  // engine signals
  logic [UCODE_ADDR_W-1:0] fetch_addr[NUM_ENGINES];
  march_instr_t fetch_instr[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] fetch_error;
  logic [NUM_ENGINES-1:0] bound;
  logic [GROUP_INDEX_W-1:0] group[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] mem_en;
  logic [NUM_ENGINES-1:0] mem_we;
  logic [NUM_ENGINES-1:0] mem_rd;
  logic [NUM_ENGINES-1:0] mem_plane;
  logic [NUM_ENGINES-1:0] mem_search;
  logic [MACRO_W-1:0] mem_sel[NUM_ENGINES];
  logic [MEM_ADDR_WIDTH-1:0] mem_addr[NUM_ENGINES];
  logic [MEM_ADDR_WIDTH-1:0] mem_rd_addr[NUM_ENGINES];
  logic [MEM_DATA_WIDTH-1:0] mem_wdata[NUM_ENGINES];
  logic [MEM_DATA_WIDTH-1:0] rdata[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] hit;
  logic [NUM_ENGINES-1:0] multi_hit;
  logic [MEM_ADDR_WIDTH-1:0] hit_index[NUM_ENGINES];
  logic [NUM_ENGINES-1:0] parity_fault;
  logic parity_fault_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      store_r <= '0;
    end else if (i_ucode_write) begin
      store_r[i_ucode_write_addr] <= {^i_ucode_write_data, i_ucode_write_data};
    end
  end

  always_comb begin
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      fetch_instr[engine] = store_r[fetch_addr[engine]][INSTR_W-1:0];
      fetch_error[engine] = ^store_r[fetch_addr[engine]];
    end
  end

  // engines
  for (genvar engine = 0; engine < NUM_ENGINES; engine++) begin : g_engine
    logic issue_read;
    logic issue_search;
    logic issue_invert;
    logic issue_alternate;
    logic issue_expect_hit;
    logic issue_expect_multi;
    logic issue_uncovered;
    logic [1:0] latency;
    logic [MEM_DATA_WIDTH-1:0] mask;
    logic retire;
    logic word_push;
    fail_entry_t word_entry;
    logic fail_valid;
    logic [MACRO_W-1:0] fail_macro;
    logic [MEM_ADDR_WIDTH-1:0] fail_address;
    logic fail_search;
    fail_detail_t fail_detail;
    logic end_push;
    fail_entry_t end_entry;
    logic [QUEUE_COUNT_W-1:0] queue_count;
    logic queue_push;
    fail_entry_t queue_entry;
    logic [FAIL_ENTRY_W-1:0] queue_head;

    mbst_march_engine #(
        .NUM_GROUPS(NUM_GROUPS),
        .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
        .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
        .QUEUE_CAPACITY(QUEUE_CAPACITY),
        .MACRO_CLASS(MACRO_CLASS)
    ) u_engine (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start_valid(i_start_valid[engine]),
        .i_start(i_start),
        .i_abort(i_abort[engine]),
        .o_done_valid(o_done_valid[engine]),
        .i_done_ready(i_done_ready[engine]),
        .o_done(o_done[engine]),
        .o_fetch_addr(fetch_addr[engine]),
        .i_fetch_instr(fetch_instr[engine]),
        .i_fetch_error(fetch_error[engine]),
        .o_bound(bound[engine]),
        .o_group(group[engine]),
        .o_mem_en(mem_en[engine]),
        .o_mem_we(mem_we[engine]),
        .o_mem_rd(mem_rd[engine]),
        .o_mem_plane(mem_plane[engine]),
        .o_mem_search(mem_search[engine]),
        .o_mem_sel(mem_sel[engine]),
        .o_mem_addr(mem_addr[engine]),
        .o_mem_rd_addr(mem_rd_addr[engine]),
        .o_mem_wdata(mem_wdata[engine]),
        .o_issue_read(issue_read),
        .o_issue_search(issue_search),
        .o_issue_invert(issue_invert),
        .o_issue_alternate(issue_alternate),
        .o_issue_expect_hit(issue_expect_hit),
        .o_issue_expect_multi(issue_expect_multi),
        .o_issue_uncovered(issue_uncovered),
        .o_latency(latency),
        .o_mask(mask),
        .i_retire(retire),
        .i_word_fail(word_push),
        .i_word_uncovered(word_entry.uncovered),
        .i_fail_valid(fail_valid),
        .i_fail_macro(fail_macro),
        .i_fail_address(fail_address),
        .i_fail_search(fail_search),
        .i_fail_detail(fail_detail),
        .o_end_push(end_push),
        .o_end_entry(end_entry),
        .i_queue_count(queue_count),
        .i_repair_valid(i_repair_valid[engine]),
        .i_repair(i_repair[engine]),
        .o_parity_fault(parity_fault[engine])
    );

    mbst_march_compare #(
        .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
        .MEM_DATA_WIDTH(MEM_DATA_WIDTH)
    ) u_compare (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_latency(latency),
        .i_mask(mask),
        .i_issue_read(issue_read),
        .i_issue_search(issue_search),
        .i_issue_invert(issue_invert),
        .i_issue_alternate(issue_alternate),
        .i_issue_expect_hit(issue_expect_hit),
        .i_issue_expect_multi(issue_expect_multi),
        .i_issue_uncovered(issue_uncovered),
        .i_issue_macro(mem_sel[engine]),
        .i_issue_address(mem_rd_addr[engine]),
        .i_rdata(rdata[engine]),
        .i_hit(hit[engine]),
        .i_multi_hit(multi_hit[engine]),
        .i_hit_index(hit_index[engine]),
        .o_retire(retire),
        .o_push(word_push),
        .o_push_entry(word_entry),
        .o_fail_valid(fail_valid),
        .o_fail_macro(fail_macro),
        .o_fail_address(fail_address),
        .o_fail_search(fail_search),
        .o_fail_detail(fail_detail)
    );

    // fail queue
    assign queue_push  = word_push || end_push;
    assign queue_entry = end_push ? end_entry : word_entry;

    mbst_march_fifo #(
        .WIDTH(FAIL_ENTRY_W),
        .CAPACITY(QUEUE_CAPACITY)
    ) u_queue (
        .i_clk  (i_clk),
        .i_rst_n(i_rst_n),
        .i_push (queue_push),
        .i_data (queue_entry),
        .o_valid(o_fail_valid[engine]),
        .i_ready(i_fail_ready[engine]),
        .o_data (queue_head),
        .o_count(queue_count)
    );

    assign o_fail[engine] = fail_entry_t'(queue_head);

`ifndef SYNTHESIS
    a_single_push :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(word_push && end_push))
    else $error("mbst_march: fail word and end entry pushed together");

    a_queue_not_full :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      queue_push |-> queue_count < QUEUE_COUNT_W'(QUEUE_CAPACITY))
    else $error("mbst_march: push into a full fail queue");
`endif
  end

  // crossbar
  mbst_march_xbar #(
      .NUM_GROUPS(NUM_GROUPS),
      .NUM_ENGINES(NUM_ENGINES),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH)
  ) u_xbar (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_bound(bound),
      .i_group(group),
      .i_en(mem_en),
      .i_we(mem_we),
      .i_rd(mem_rd),
      .i_plane(mem_plane),
      .i_search(mem_search),
      .i_sel(mem_sel),
      .i_addr(mem_addr),
      .i_rd_addr(mem_rd_addr),
      .i_wdata(mem_wdata),
      .o_rdata(rdata),
      .o_hit(hit),
      .o_multi_hit(multi_hit),
      .o_hit_index(hit_index),
      .o_mem_test(o_mem_test),
      .o_mem_en(o_mem_en),
      .o_mem_we(o_mem_we),
      .o_mem_rd(o_mem_rd),
      .o_mem_plane(o_mem_plane),
      .o_mem_search(o_mem_search),
      .o_mem_sel(o_mem_sel),
      .o_mem_addr(o_mem_addr),
      .o_mem_rd_addr(o_mem_rd_addr),
      .o_mem_wdata(o_mem_wdata),
      .i_mem_rdata(i_mem_rdata),
      .i_mem_hit(i_mem_hit),
      .i_mem_multi_hit(i_mem_multi_hit),
      .i_mem_hit_index(i_mem_hit_index)
  );

  // fault events
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_fault_r <= 1'b0;
    end else begin
      parity_fault_r <= |parity_fault;
    end
  end

  always_comb begin
    o_fault_events = '0;
    o_fault_events[FAULT_PARITY] = parity_fault_r;
  end

`ifndef SYNTHESIS
  // strobes of each group against the class of the selected position
  for (genvar g = 0; g < NUM_GROUPS; g++) begin : g_class_checks
    macro_class_e selected;

    assign selected = macro_class_e'(MACRO_CLASS[2*(g*GROUP_MACROS+int'(o_mem_sel[g]))+:2]);

    a_regfile_word_pair :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd[g] && o_mem_en[g] |-> o_mem_rd_addr[g] != o_mem_addr[g])
    else $error("mbst_march: read and write of one register file word in group %0d", g);

    a_tcam_strobes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_search[g] || o_mem_plane[g] |-> selected == MACRO_TCAM)
    else
      $error("mbst_march: search or plane select on a position of group %0d that is not a TCAM", g);

    a_regfile_read_port :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_rd[g] |-> selected == MACRO_REGFILE)
    else
      $error(
          "mbst_march: read port strobe on a position of group %0d that is not a register file", g
      );

    a_regfile_write_only :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_en[g] && selected == MACRO_REGFILE |-> o_mem_we[g])
    else $error("mbst_march: register file of group %0d strobed without a write", g);

    a_plane_with_strobe :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_mem_plane[g] |-> o_mem_en[g])
    else $error("mbst_march: plane select of group %0d without a strobe", g);
  end
`endif

endmodule
