module mbst_formal_march_engine
  import mbst_pkg::*;
#(
    parameter int NUM_GROUPS = 2,
    parameter int MEM_ADDR_WIDTH = 3,
    parameter int MEM_DATA_WIDTH = 8,
    parameter int QUEUE_CAPACITY = 4,
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_CAPACITY + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot
    input logic i_start_valid,
    input slot_start_t i_start,
    input logic i_abort,
    input logic i_done_ready,

    // microcode fetch
    input march_instr_t i_fetch_instr,
    input logic i_fetch_error,

    // compare and queue side
    input logic i_retire,
    input logic i_word_fail,
    input logic i_word_uncovered,
    input logic i_fail_valid,
    input logic [MACRO_W-1:0] i_fail_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_fail_address,
    input logic i_fail_search,
    input fail_detail_t i_fail_detail,
    input logic [QUEUE_COUNT_W-1:0] i_queue_count,
    input logic i_repair_valid,
    input repair_rsp_t i_repair
);

  // group 0 as the default build, group 1 cycling SRAM, register file and
  // TCAM from position 0 up
  localparam logic [MACRO_CLASS_W-1:0] CLASSES = MACRO_CLASS_W'({32'h2492_4924, 32'hA500_0000});

  logic busy_r;
  logic start_valid;
  logic done_valid;
  slot_done_t done;
  logic [UCODE_ADDR_W-1:0] fetch_addr;
  logic bound;
  logic [GROUP_INDEX_W-1:0] group;
  logic mem_en;
  logic mem_we;
  logic mem_rd;
  logic mem_plane;
  logic mem_search;
  logic [MACRO_W-1:0] mem_sel;
  logic [MEM_ADDR_WIDTH-1:0] mem_addr;
  logic [MEM_ADDR_WIDTH-1:0] mem_rd_addr;
  logic [MEM_DATA_WIDTH-1:0] mem_wdata;
  logic issue_read;
  logic issue_search;
  logic issue_invert;
  logic issue_alternate;
  logic issue_expect_hit;
  logic issue_expect_multi;
  logic issue_uncovered;
  logic [1:0] latency;
  logic [MEM_DATA_WIDTH-1:0] mask;
  logic end_push;
  fail_entry_t end_entry;
  logic parity_fault;
  macro_class_e selected;

  // slot rule: a start only while the slot is idle
  assign start_valid = i_start_valid && !busy_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
    end else if (start_valid) begin
      busy_r <= 1'b1;
    end else if (done_valid && i_done_ready) begin
      busy_r <= 1'b0;
    end
  end

  mbst_march_engine #(
      .NUM_GROUPS(NUM_GROUPS),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
      .QUEUE_CAPACITY(QUEUE_CAPACITY),
      .MACRO_CLASS(CLASSES)
  ) u_engine (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_valid(start_valid),
      .i_start(i_start),
      .i_abort(i_abort),
      .o_done_valid(done_valid),
      .i_done_ready(i_done_ready),
      .o_done(done),
      .o_fetch_addr(fetch_addr),
      .i_fetch_instr(i_fetch_instr),
      .i_fetch_error(i_fetch_error),
      .o_bound(bound),
      .o_group(group),
      .o_mem_en(mem_en),
      .o_mem_we(mem_we),
      .o_mem_rd(mem_rd),
      .o_mem_plane(mem_plane),
      .o_mem_search(mem_search),
      .o_mem_sel(mem_sel),
      .o_mem_addr(mem_addr),
      .o_mem_rd_addr(mem_rd_addr),
      .o_mem_wdata(mem_wdata),
      .o_issue_read(issue_read),
      .o_issue_search(issue_search),
      .o_issue_invert(issue_invert),
      .o_issue_alternate(issue_alternate),
      .o_issue_expect_hit(issue_expect_hit),
      .o_issue_expect_multi(issue_expect_multi),
      .o_issue_uncovered(issue_uncovered),
      .o_latency(latency),
      .o_mask(mask),
      .i_retire(i_retire),
      .i_word_fail(i_word_fail),
      .i_word_uncovered(i_word_uncovered),
      .i_fail_valid(i_fail_valid),
      .i_fail_macro(i_fail_macro),
      .i_fail_address(i_fail_address),
      .i_fail_search(i_fail_search),
      .i_fail_detail(i_fail_detail),
      .o_end_push(end_push),
      .o_end_entry(end_entry),
      .i_queue_count(i_queue_count),
      .i_repair_valid(i_repair_valid),
      .i_repair(i_repair),
      .o_parity_fault(parity_fault)
  );

  assign selected = macro_class_e'(CLASSES[2*(int'(group)*GROUP_MACROS+int'(mem_sel))+:2]);

  // outputs the properties do not watch
  logic unused_outputs;
  assign unused_outputs = ^{
    done,
    fetch_addr,
    bound,
    mem_wdata,
    issue_read,
    issue_search,
    issue_invert,
    issue_alternate,
    issue_expect_hit,
    issue_expect_multi,
    issue_uncovered,
    latency,
    mask,
    end_push,
    end_entry,
    parity_fault
  };

  // immediate properties for the proof
  logic checking_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
    end
  end

  always_comb begin
    if (checking_r && i_rst_n) begin
      regfile_word_pair : assert (!(mem_rd && mem_we && mem_rd_addr == mem_addr));
      tcam_strobes : assert (!(mem_search || mem_plane) || selected == MACRO_TCAM);
      regfile_read_port : assert (!mem_rd || selected == MACRO_REGFILE);
      regfile_write_only : assert (!(mem_en && selected == MACRO_REGFILE) || mem_we);
      plane_with_strobe : assert (!mem_plane || mem_en);
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, and a fail queue that never counts above its capacity
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    assume (i_queue_count <= QUEUE_COUNT_W'(QUEUE_CAPACITY));
  end

  // induction helpers: the class follows the macro, the address stays inside
  // the element and maps to one word, and a pending two-port write is for the
  // word read before the current one
  // state codes of the engine, in its declaration order
  localparam logic [3:0] STATE_IDLE = 4'd0;
  localparam logic [3:0] STATE_RUN = 4'd3;
  localparam logic [3:0] STATE_DRAIN = 4'd4;

  // element types that each class lacks, as the interface specification lists them
  function automatic logic lacks(input macro_class_e macro_class, input march_element_e element);
    case (macro_class)
      MACRO_SRAM: return element != ELEMENT_ONE_PORT;
      MACRO_REGFILE: return element inside {ELEMENT_TCAM, ELEMENT_BIT_WALK};
      default: return element == ELEMENT_TWO_PORT;
    endcase
  endfunction

  logic running;
  logic strobe;
  logic [MEM_ADDR_WIDTH-1:0] row_limit;

  assign running = u_engine.state_r == STATE_RUN;
  assign strobe = mem_en || mem_rd || mem_search || mem_plane;
  assign row_limit = MEM_ADDR_WIDTH'(u_engine.row_max_r << u_engine.column_bits_r)
      >> u_engine.column_bits_r;

  always_comb begin
    if (checking_r && i_rst_n) begin
      class_of_macro :
      assert (u_engine.state_r == STATE_IDLE
          || u_engine.class_r == macro_class_e'(
              CLASSES[2*(int'(u_engine.group_r)*GROUP_MACROS+int'(u_engine.macro_r))+:2]));
      class_of_strobe : assert (!strobe || u_engine.u_issue.class_r == selected);
      strobe_while_bound : assert (!strobe || u_engine.state_r inside {STATE_RUN, STATE_DRAIN});
      column_fits : assert ((u_engine.col_max_r >> u_engine.column_bits_r) == '0);
      row_fits : assert (row_limit == u_engine.row_max_r);
      pending_two_port : assert (!u_engine.pending_r || u_engine.two_port);
      tail_pending : assert (!u_engine.tail_r || u_engine.pending_r);
      if (running) begin
        class_has_element : assert (!lacks(u_engine.class_r, u_engine.cur_r.element));
        row_inside : assert (u_engine.row_r <= u_engine.element_row_max);
        column_inside : assert (u_engine.col_r <= u_engine.element_col_max);
        pending_other_word :
        assert (!u_engine.pending_r || u_engine.tail_r
            || u_engine.u_issue.prev_address_r != u_engine.u_issue.address);
      end
    end
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      two_port_pair : cover (mem_rd && mem_we);
      read_port_alone : cover (mem_rd && !mem_we);
      write_port_alone : cover (mem_en && mem_we && selected == MACRO_REGFILE && !mem_rd);
      search_seen : cover (mem_search);
      walk_search : cover (mem_search && u_engine.u_issue.walk_r);
      plane_write : cover (mem_plane && mem_we);
      plane_read : cover (mem_plane && !mem_we);
      class_end : cover (u_engine.class_fail_r);
      tcam_of_group_one : cover (mem_search && group == GROUP_INDEX_W'(1));
    end
  end
`endif

endmodule
