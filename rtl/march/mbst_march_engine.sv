module mbst_march_engine #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter int QUEUE_CAPACITY = mbst_pkg::FAIL_QUEUE_DEPTH,
    parameter logic [mbst_pkg::MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT,
    localparam int GROUP_INDEX_W = NUM_GROUPS > 1 ? $clog2(NUM_GROUPS) : 1,
    localparam int QUEUE_COUNT_W = $clog2(QUEUE_CAPACITY + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot
    input logic i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    input logic i_abort,
    output logic o_done_valid,
    input logic i_done_ready,
    output mbst_pkg::slot_done_t o_done,

    // microcode fetch
    output logic [mbst_pkg::UCODE_ADDR_W-1:0] o_fetch_addr,
    input mbst_pkg::march_instr_t i_fetch_instr,
    input logic i_fetch_error,

    // operation stage
    output logic o_bound,
    output logic [GROUP_INDEX_W-1:0] o_group,
    output logic o_mem_en,
    output logic o_mem_we,
    output logic o_mem_rd,
    output logic o_mem_plane,
    output logic o_mem_search,
    output logic [mbst_pkg::MACRO_W-1:0] o_mem_sel,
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
    input logic [mbst_pkg::MACRO_W-1:0] i_fail_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_fail_address,
    input logic i_fail_search,
    input mbst_pkg::fail_detail_t i_fail_detail,

    // fail queue
    output logic o_end_push,
    output mbst_pkg::fail_entry_t o_end_entry,
    input logic [QUEUE_COUNT_W-1:0] i_queue_count,

    // repair response
    input logic i_repair_valid,
    input mbst_pkg::repair_rsp_t i_repair,

    output logic o_parity_fault
);

  import mbst_pkg::*;

  localparam int ROW_W = MEM_ADDR_WIDTH;
  localparam int SUM_W = QUEUE_COUNT_W + 1;
  localparam logic [UCODE_ADDR_W-1:0] LAST_PC = UCODE_ADDR_W'(UCODE_DEPTH - 1);

  typedef enum logic [3:0] {
    ENGINE_IDLE,
    ENGINE_LOAD,
    ENGINE_ENTER,
    ENGINE_RUN,
    ENGINE_DRAIN,
    ENGINE_MACRO_WAIT,
    ENGINE_END_PUSH,
    ENGINE_RUN_WAIT,
    ENGINE_DONE
  } engine_state_e;

  // class of a macro position, a constant table
  function automatic macro_class_e class_of(input logic [GROUP_INDEX_W-1:0] group,
                                            input logic [MACRO_W-1:0] macro);
    return macro_class_e'(MACRO_CLASS[2*(int'(group)*GROUP_MACROS+int'(macro))+:2]);
  endfunction

  function automatic logic class_lacks(input macro_class_e macro_class,
                                       input march_element_e element);
    case (macro_class)
      MACRO_REGFILE: return !(element inside {ELEMENT_ONE_PORT, ELEMENT_TWO_PORT});
      MACRO_TCAM: return element == ELEMENT_TWO_PORT;
      default: return element != ELEMENT_ONE_PORT;
    endcase
  endfunction

  engine_state_e state_r;
  engine_state_e state_nxt;

  // test setup
  mbist_fields_t fields;
  logic [GROUP_INDEX_W-1:0] group_r;
  logic builtin_r;
  logic [UCODE_ADDR_W-1:0] start_pc_r;
  logic [MACRO_W-1:0] last_macro_r;
  logic [3:0] column_bits_r;
  logic fast_row_r;
  background_e background_r;
  logic alternate_r;
  logic [1:0] latency_r;
  logic [MEM_DATA_WIDTH-1:0] mask_nxt;
  logic [MEM_DATA_WIDTH-1:0] mask_r;
  logic [ROW_W-1:0] row_max_nxt;
  logic [ROW_W-1:0] col_max_nxt;
  logic [ROW_W-1:0] bit_max_nxt;
  logic [ROW_W-1:0] row_max_r;
  logic [ROW_W-1:0] col_max_r;
  logic [ROW_W-1:0] bit_max_r;

  // sequencing
  logic [MACRO_W-1:0] macro_r;
  macro_class_e class_r;
  logic [UCODE_ADDR_W-1:0] pc_r;
  march_instr_t cur_r;
  march_instr_t next_r;
  logic next_error_r;
  logic next_lacks;
  logic [2:0] op_r;
  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] col_r;
  logic [ROW_W-1:0] row_nxt;
  logic [ROW_W-1:0] col_nxt;
  logic [ROW_W-1:0] enter_row;
  logic [ROW_W-1:0] enter_col;
  logic [2:0] op_nxt;
  logic tail_r;
  logic pending_r;
  logic [UCODE_ADDR_W-1:0] fetch_index;
  march_instr_t fetched;
  march_instr_t builtin;
  logic cur_last;
  logic two_port;
  logic numeric;
  logic walk;
  logic [ROW_W-1:0] element_row_max;
  logic [ROW_W-1:0] element_col_max;
  logic element_fast_row;
  logic query;
  logic op_last;
  logic address_last;
  logic at_top;
  logic room;
  logic issue;
  logic element_end;
  logic switch_element;
  logic class_end;
  logic [QUEUE_COUNT_W-1:0] inflight_r;
  logic end_push;
  logic abort_window;
  logic run_active;

  // run status
  logic abort_r;
  logic parity_r;
  logic parity_fault_r;
  logic class_fail_r;
  logic mismatch_r;
  logic uncovered_r;
  logic detail_valid_r;
  logic [MACRO_W-1:0] detail_macro_r;
  logic [MEM_ADDR_WIDTH-1:0] detail_address_r;
  logic detail_search_r;
  fail_detail_t detail_fail_r;

  // completion
  logic done_valid_r;
  slot_done_t done_r;
  slot_done_t done_nxt;
  mbist_detail_t detail;

  // start decode
  always_comb begin
    int address_bits;
    int column_bits;
    int data_width;
    fields = i_start.desc.fields.mbist;
    address_bits = int'(fields.address_bits);
    if (address_bits > MEM_ADDR_WIDTH) begin
      address_bits = MEM_ADDR_WIDTH;
    end
    column_bits = int'(fields.column_bits);
    if (column_bits > address_bits) begin
      column_bits = address_bits;
    end
    row_max_nxt = ~({ROW_W{1'b1}} << (address_bits - column_bits));
    col_max_nxt = ~({ROW_W{1'b1}} << column_bits);
    data_width  = int'(fields.data_width);
    if (data_width >= MEM_DATA_WIDTH) begin
      mask_nxt   = '1;
      data_width = MEM_DATA_WIDTH;
    end else begin
      mask_nxt = ~({MEM_DATA_WIDTH{1'b1}} << fields.data_width);
    end
    bit_max_nxt = data_width == 0 ? '0 : ROW_W'(data_width - 1);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      group_r <= '0;
      builtin_r <= 1'b0;
      start_pc_r <= '0;
      last_macro_r <= '0;
      column_bits_r <= '0;
      fast_row_r <= 1'b0;
      background_r <= BG_SOLID;
      alternate_r <= 1'b0;
      latency_r <= 2'd1;
      row_max_r <= '0;
      col_max_r <= '0;
      bit_max_r <= '0;
    end else if (i_start_valid && state_r == ENGINE_IDLE) begin
      group_r <= GROUP_INDEX_W'(i_start.desc.common.target);
      builtin_r <= fields.builtin_program;
      start_pc_r <= fields.builtin_program ? '0 : fields.program_start;
      last_macro_r <= fields.last_macro;
      column_bits_r <= fields.column_bits > fields.address_bits ? fields.address_bits
          : fields.column_bits;
      fast_row_r <= fields.fast_row;
      background_r <= fields.background;
      alternate_r <= fields.background == BG_CHECKERBOARD || fields.background == BG_COLUMN_STRIPE;
      latency_r <= fields.read_latency;
      row_max_r <= row_max_nxt;
      col_max_r <= col_max_nxt;
      bit_max_r <= bit_max_nxt;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_start_valid && state_r == ENGINE_IDLE) begin
      mask_r <= mask_nxt;
    end
  end

  // microcode fetch
  // next_r always holds the instruction after the current one, so an element
  // switch costs no cycle.
  assign two_port = cur_r.element == ELEMENT_TWO_PORT;
  assign numeric = cur_r.element inside {ELEMENT_TCAM, ELEMENT_BIT_WALK};
  assign walk = cur_r.element == ELEMENT_BIT_WALK;
  assign element_row_max = walk ? '0 : row_max_r;
  assign element_col_max = walk ? bit_max_r : col_max_r;
  assign element_fast_row = fast_row_r && !numeric;

  assign cur_last = cur_r.end_flag || (!builtin_r && pc_r == LAST_PC);
  assign op_last = two_port || op_r == cur_r.last_op;
  assign address_last = cur_r.down ? (row_r == '0 && col_r == '0)
      : (row_r == element_row_max && col_r == element_col_max);
  assign at_top = row_r == row_max_r && col_r == col_max_r;
  assign room = (SUM_W'(i_queue_count) + SUM_W'(inflight_r)) < SUM_W'(QUEUE_CAPACITY);
  assign issue = state_r == ENGINE_RUN && !abort_r && (!query || room);
  assign element_end = issue && (two_port ? tail_r : op_last && address_last);
  assign next_lacks = class_lacks(class_r, next_r.element);
  assign switch_element = element_end && !cur_last && !next_error_r && !next_lacks;
  assign class_end = (state_r == ENGINE_ENTER && !abort_r && !next_error_r && next_lacks)
      || (element_end && !cur_last && !next_error_r && next_lacks);

  always_comb begin
    case (state_r)
      ENGINE_LOAD: fetch_index = start_pc_r;
      ENGINE_ENTER: fetch_index = start_pc_r + 1'b1;
      default: fetch_index = switch_element ? pc_r + UCODE_ADDR_W'(2) : pc_r + 1'b1;
    endcase
  end

  mbst_march_builtin u_builtin (
      .i_class(class_r),
      .i_index(fetch_index),
      .o_instr(builtin)
  );

  assign o_fetch_addr = fetch_index;
  assign fetched = builtin_r ? builtin : i_fetch_instr;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      next_error_r <= 1'b0;
    end else begin
      next_error_r <= !builtin_r && i_fetch_error;
    end
  end

  always_ff @(posedge i_clk) begin
    next_r <= fetched;
  end

  // address and operation step
  // A bit walk steps the column alone, over the key bits.
  assign enter_row = next_r.down && next_r.element != ELEMENT_BIT_WALK ? row_max_r : '0;
  assign enter_col = !next_r.down ? '0 : next_r.element == ELEMENT_BIT_WALK ? bit_max_r : col_max_r;

  always_comb begin
    row_nxt = row_r;
    col_nxt = col_r;
    op_nxt  = op_r;
    if (state_r == ENGINE_ENTER) begin
      op_nxt  = '0;
      row_nxt = enter_row;
      col_nxt = enter_col;
    end else if (issue) begin
      if (!op_last) begin
        op_nxt = op_r + 1'b1;
      end else begin
        op_nxt = '0;
        if (switch_element) begin
          row_nxt = enter_row;
          col_nxt = enter_col;
        end else if (!address_last) begin
          case ({
            cur_r.down, element_fast_row
          })
            2'b00: begin
              if (col_r == element_col_max) begin
                col_nxt = '0;
                row_nxt = row_r + 1'b1;
              end else begin
                col_nxt = col_r + 1'b1;
              end
            end
            2'b01: begin
              if (row_r == element_row_max) begin
                row_nxt = '0;
                col_nxt = col_r + 1'b1;
              end else begin
                row_nxt = row_r + 1'b1;
              end
            end
            2'b10: begin
              if (col_r == '0) begin
                col_nxt = element_col_max;
                row_nxt = row_r - 1'b1;
              end else begin
                col_nxt = col_r - 1'b1;
              end
            end
            default: begin
              if (row_r == '0) begin
                row_nxt = element_row_max;
                col_nxt = col_r - 1'b1;
              end else begin
                row_nxt = row_r - 1'b1;
              end
            end
          endcase
        end
      end
    end
  end

  // two-port pairing
  // The last read of a two-port element leaves one cycle for the write of
  // its address alone.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      tail_r <= 1'b0;
      pending_r <= 1'b0;
    end else if (state_r == ENGINE_ENTER || element_end || state_r != ENGINE_RUN) begin
      tail_r <= 1'b0;
      pending_r <= 1'b0;
    end else if (issue && two_port) begin
      tail_r <= address_last;
      pending_r <= 1'b1;
    end
  end

  // operation stage
  mbst_march_issue #(
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .MEM_DATA_WIDTH(MEM_DATA_WIDTH)
  ) u_issue (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_column_bits(column_bits_r),
      .i_background(background_r),
      .i_alternate(alternate_r),
      .i_mask(mask_r),
      .i_class(class_r),
      .i_macro(macro_r),
      .i_instr(cur_r),
      .i_op_index(op_r),
      .i_tail(tail_r),
      .i_pending(pending_r),
      .i_row(row_r),
      .i_col(col_r),
      .i_at_top(at_top),
      .o_query(query),
      .i_issue(issue),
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
      .o_issue_uncovered(o_issue_uncovered)
  );

  // state machine
  assign end_push = (state_r == ENGINE_DRAIN && inflight_r == '0 && !abort_r && !parity_r
      && !class_fail_r && room) || (state_r == ENGINE_END_PUSH && room);

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      ENGINE_IDLE: begin
        if (i_start_valid) begin
          state_nxt = ENGINE_LOAD;
        end
      end
      ENGINE_LOAD: begin
        state_nxt = abort_r ? ENGINE_DRAIN : ENGINE_ENTER;
      end
      ENGINE_ENTER: begin
        state_nxt = (abort_r || next_error_r || next_lacks) ? ENGINE_DRAIN : ENGINE_RUN;
      end
      ENGINE_RUN: begin
        if (abort_r || (element_end && !switch_element)) begin
          state_nxt = ENGINE_DRAIN;
        end
      end
      ENGINE_DRAIN: begin
        if (inflight_r == '0) begin
          if (abort_r || parity_r || class_fail_r) begin
            state_nxt = ENGINE_END_PUSH;
          end else if (end_push) begin
            state_nxt = ENGINE_MACRO_WAIT;
          end
        end
      end
      ENGINE_MACRO_WAIT: begin
        if (i_repair_valid) begin
          state_nxt = (abort_r || macro_r == last_macro_r) ? ENGINE_END_PUSH : ENGINE_LOAD;
        end
      end
      ENGINE_END_PUSH: begin
        if (end_push) begin
          state_nxt = ENGINE_RUN_WAIT;
        end
      end
      ENGINE_RUN_WAIT: begin
        if (i_repair_valid) begin
          state_nxt = ENGINE_DONE;
        end
      end
      ENGINE_DONE: begin
        if (i_done_ready) begin
          state_nxt = ENGINE_IDLE;
        end
      end
      default: state_nxt = ENGINE_IDLE;
    endcase
  end

  // group bound, from the start until the reads of the run have returned
  assign run_active = state_r inside {
    ENGINE_LOAD, ENGINE_ENTER, ENGINE_RUN, ENGINE_DRAIN, ENGINE_MACRO_WAIT
  };

  // An abort is taken until the run completes, which covers the chain shift
  // that closes a failed run. A passing run is complete once its run end is
  // pushed, because the repair unit may release fuse program requests as soon
  // as it takes that entry.
  assign abort_window = run_active || (state_r == ENGINE_END_PUSH && !end_push)
      || (state_r == ENGINE_RUN_WAIT && (mismatch_r || parity_r));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= ENGINE_IDLE;
      macro_r <= '0;
      class_r <= MACRO_SRAM;
      pc_r <= '0;
      op_r <= '0;
      row_r <= '0;
      col_r <= '0;
      inflight_r <= '0;
      abort_r <= 1'b0;
      parity_r <= 1'b0;
      parity_fault_r <= 1'b0;
      class_fail_r <= 1'b0;
      mismatch_r <= 1'b0;
      uncovered_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      op_r <= op_nxt;
      row_r <= row_nxt;
      col_r <= col_nxt;
      inflight_r <= inflight_r + QUEUE_COUNT_W'(issue && query) - QUEUE_COUNT_W'(i_retire);
      parity_fault_r <= 1'b0;
      if (state_r == ENGINE_IDLE && i_start_valid) begin
        macro_r <= fields.first_macro;
        class_r <= class_of(GROUP_INDEX_W'(i_start.desc.common.target), fields.first_macro);
        abort_r <= 1'b0;
        parity_r <= 1'b0;
        class_fail_r <= 1'b0;
        mismatch_r <= 1'b0;
        uncovered_r <= 1'b0;
      end else begin
        if (abort_window && i_abort) begin
          abort_r <= 1'b1;
        end
        if (i_word_fail) begin
          mismatch_r <= 1'b1;
        end
        if (i_word_fail && i_word_uncovered) begin
          uncovered_r <= 1'b1;
        end
        if ((state_r == ENGINE_ENTER && next_error_r && !abort_r)
            || (element_end && !cur_last && next_error_r)) begin
          parity_r <= 1'b1;
          parity_fault_r <= 1'b1;
        end
        if (class_end) begin
          class_fail_r <= 1'b1;
        end
        if (state_r == ENGINE_MACRO_WAIT && i_repair_valid && !abort_r
            && macro_r != last_macro_r) begin
          macro_r <= macro_r + 1'b1;
          class_r <= class_of(group_r, macro_r + 1'b1);
        end
        if (state_r == ENGINE_ENTER) begin
          pc_r <= start_pc_r;
        end else if (switch_element) begin
          pc_r <= pc_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == ENGINE_ENTER || switch_element) begin
      cur_r <= next_r;
    end
  end

  // first failure
  // A class end names its macro until a read or search still in flight
  // reports the first failure.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detail_valid_r   <= 1'b0;
      detail_macro_r   <= '0;
      detail_address_r <= '0;
      detail_search_r  <= 1'b0;
      detail_fail_r    <= '0;
    end else if (state_r == ENGINE_IDLE && i_start_valid) begin
      detail_valid_r   <= 1'b0;
      detail_macro_r   <= '0;
      detail_address_r <= '0;
      detail_search_r  <= 1'b0;
      detail_fail_r    <= '0;
    end else if (i_fail_valid && !detail_valid_r) begin
      detail_valid_r   <= 1'b1;
      detail_macro_r   <= i_fail_macro;
      detail_address_r <= i_fail_address;
      detail_search_r  <= i_fail_search;
      detail_fail_r    <= i_fail_detail;
    end else if (class_end && !detail_valid_r) begin
      detail_macro_r <= macro_r;
    end
  end

  assign o_bound = run_active;
  assign o_group = group_r;
  assign o_latency = latency_r;
  assign o_mask = mask_r;

  // fail queue entries
  assign o_end_push = end_push;

  always_comb begin
    o_end_entry = '0;
    o_end_entry.kind = state_r == ENGINE_END_PUSH ? FAIL_RUN_END : FAIL_MACRO_END;
    o_end_entry.macro = macro_r;
    o_end_entry.run_passed = !mismatch_r && !abort_r && !parity_r && !class_fail_r;
    o_end_entry.run_failed = mismatch_r || parity_r || class_fail_r;
    o_end_entry.uncovered = state_r == ENGINE_END_PUSH && (uncovered_r || class_fail_r);
  end

  // completion
  always_comb begin
    detail = '0;
    detail.macro = detail_macro_r;
    detail.address = $bits(detail.address)'(detail_address_r);
    detail.fail = detail_fail_r;
    detail.search = detail_search_r;
    detail.repair = i_repair.outcome;
    detail.cam_overflow = i_repair.cam_overflow;
    done_nxt = '0;
    done_nxt.detail = DETAIL_W'(detail);
    done_nxt.new_repair = i_repair.new_repair;
    if (abort_r) begin
      done_nxt.status = DONE_ABORTED;
      done_nxt.cause  = CAUSE_NONE;
    end else if (parity_r) begin
      done_nxt.status = DONE_FAIL;
      done_nxt.cause  = CAUSE_MISMATCH;
    end else if (class_fail_r) begin
      done_nxt.status = DONE_FAIL;
      done_nxt.cause  = CAUSE_CLASS_ELEMENT;
    end else if (mismatch_r) begin
      done_nxt.status = DONE_FAIL;
      done_nxt.cause = i_repair.outcome == REPAIR_UNREPAIRABLE ? CAUSE_UNREPAIRABLE
          : CAUSE_MISMATCH;
    end else begin
      done_nxt.status = DONE_PASS;
      done_nxt.cause  = CAUSE_NONE;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      done_valid_r <= 1'b0;
      done_r <= '0;
    end else if (state_r == ENGINE_RUN_WAIT && i_repair_valid) begin
      done_valid_r <= 1'b1;
      done_r <= done_nxt;
    end else if (done_valid_r && i_done_ready) begin
      done_valid_r <= 1'b0;
    end
  end

  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_parity_fault = parity_fault_r;

  // fields the engine does not use
  logic unused_fields;
  assign unused_fields = ^{
    i_start.entry,
    i_start.run,
    i_start.online,
    i_start.desc.common,
    fields.reserved,
    fields.repair_enable,
    fields.address_bits
  };

`ifndef SYNTHESIS
  // slot handshake
  a_start_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> state_r == ENGINE_IDLE)
  else $error("mbst_march_engine: start while busy");

  a_done_hold :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_done_valid && !i_done_ready |=> o_done_valid && $stable(
      o_done
  ))
  else $error("mbst_march_engine: completion dropped before it was taken");

  // one response per end entry
  a_response_expected :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_repair_valid |-> state_r == ENGINE_MACRO_WAIT || state_r == ENGINE_RUN_WAIT)
  else $error("mbst_march_engine: repair response without a pending end entry");

  // read accounting
  a_queue_room :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    (SUM_W'(i_queue_count) + SUM_W'(inflight_r)) <= SUM_W'(QUEUE_CAPACITY))
  else $error("mbst_march_engine: reads in flight exceed the free queue entries");

  a_retire_counted :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_retire |-> inflight_r != '0)
  else $error("mbst_march_engine: read retired that was never issued");

  a_end_after_drain :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    o_end_push |-> inflight_r == '0 && !i_word_fail)
  else $error("mbst_march_engine: end entry pushed with reads in flight");

  // elements run only on the classes that have them
  a_class_has_element :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) issue |-> !class_lacks(
      class_r, cur_r.element
  ))
  else $error("mbst_march_engine: element issued on a class that lacks it");

  a_class_of_macro :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) run_active |-> class_r == class_of(
      group_r, macro_r
  ))
  else $error("mbst_march_engine: class does not belong to the current macro");
`endif

endmodule
