module mbst_march_engine #(
    parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
    parameter int QUEUE_CAPACITY = mbst_pkg::FAIL_QUEUE_DEPTH,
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
    output logic [mbst_pkg::MACRO_W-1:0] o_mem_sel,
    output logic [MEM_ADDR_WIDTH-1:0] o_mem_addr,
    output logic [MEM_DATA_WIDTH-1:0] o_mem_wdata,
    output logic o_issue_read,
    output logic o_issue_invert,

    // compare setup and results
    output logic [1:0] o_latency,
    output logic o_alternate,
    output logic [MEM_DATA_WIDTH-1:0] o_mask,
    input logic i_retire,
    input logic i_word_fail,
    input logic i_fail_valid,
    input logic [mbst_pkg::MACRO_W-1:0] i_fail_macro,
    input logic [MEM_ADDR_WIDTH-1:0] i_fail_address,
    input logic [mbst_pkg::BIT_W-1:0] i_fail_low_bit,
    input logic [mbst_pkg::BIT_COUNT_W-1:0] i_fail_count,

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

  // built-in March C-
  function automatic march_instr_t builtin_instr(input logic [UCODE_ADDR_W-1:0] index);
    march_instr_t instr;
    instr = '0;
    case (index)
      UCODE_ADDR_W'(0): begin
        instr.last_op = 3'd0;
      end
      UCODE_ADDR_W'(1): begin
        instr.last_op  = 3'd1;
        instr.is_read  = 8'b0000_0001;
        instr.polarity = 8'b0000_0010;
      end
      UCODE_ADDR_W'(2): begin
        instr.last_op  = 3'd1;
        instr.is_read  = 8'b0000_0001;
        instr.polarity = 8'b0000_0001;
      end
      UCODE_ADDR_W'(3): begin
        instr.down = 1'b1;
        instr.last_op = 3'd1;
        instr.is_read = 8'b0000_0001;
        instr.polarity = 8'b0000_0010;
      end
      UCODE_ADDR_W'(4): begin
        instr.down = 1'b1;
        instr.last_op = 3'd1;
        instr.is_read = 8'b0000_0001;
        instr.polarity = 8'b0000_0001;
      end
      default: begin
        instr.last_op  = 3'd0;
        instr.is_read  = 8'b0000_0001;
        instr.end_flag = 1'b1;
      end
    endcase
    return instr;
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
  logic [ROW_W-1:0] row_max_r;
  logic [ROW_W-1:0] col_max_r;

  // sequencing
  logic [MACRO_W-1:0] macro_r;
  logic [UCODE_ADDR_W-1:0] pc_r;
  march_instr_t cur_r;
  march_instr_t next_r;
  logic next_error_r;
  logic [2:0] op_r;
  logic [ROW_W-1:0] row_r;
  logic [ROW_W-1:0] col_r;
  logic [ROW_W-1:0] row_nxt;
  logic [ROW_W-1:0] col_nxt;
  logic [2:0] op_nxt;
  logic [UCODE_ADDR_W-1:0] fetch_index;
  march_instr_t fetched;
  logic cur_last;
  logic op_read;
  logic op_last;
  logic address_last;
  logic room;
  logic issue;
  logic element_end;
  logic switch_element;
  logic invert;
  logic [QUEUE_COUNT_W-1:0] inflight_r;
  logic end_push;
  logic abort_window;
  logic run_active;

  // run status
  logic abort_r;
  logic parity_r;
  logic parity_fault_r;
  logic mismatch_r;
  logic detail_valid_r;
  logic [MACRO_W-1:0] detail_macro_r;
  logic [MEM_ADDR_WIDTH-1:0] detail_address_r;
  logic [BIT_W-1:0] detail_low_bit_r;
  logic [BIT_COUNT_W-1:0] detail_count_r;

  // operation stage
  logic mem_en_r;
  logic mem_we_r;
  logic read_r;
  logic invert_r;
  logic [MACRO_W-1:0] sel_r;
  logic [MEM_ADDR_WIDTH-1:0] addr_r;
  logic [MEM_DATA_WIDTH-1:0] alternate_bits;

  // completion
  logic done_valid_r;
  slot_done_t done_r;
  slot_done_t done_nxt;
  mbist_detail_t detail;

  // start decode
  always_comb begin
    int address_bits;
    int column_bits;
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
    if (int'(fields.data_width) >= MEM_DATA_WIDTH) begin
      mask_nxt = '1;
    end else begin
      mask_nxt = ~({MEM_DATA_WIDTH{1'b1}} << fields.data_width);
    end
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
  assign cur_last = cur_r.end_flag || (!builtin_r && pc_r == LAST_PC);
  assign op_read = cur_r.is_read[op_r];
  assign op_last = op_r == cur_r.last_op;
  assign address_last = cur_r.down ? (row_r == '0 && col_r == '0)
      : (row_r == row_max_r && col_r == col_max_r);
  assign room = (SUM_W'(i_queue_count) + SUM_W'(inflight_r)) < SUM_W'(QUEUE_CAPACITY);
  assign issue = state_r == ENGINE_RUN && !abort_r && (!op_read || room);
  assign element_end = issue && op_last && address_last;
  assign switch_element = element_end && !cur_last && !next_error_r;

  always_comb begin
    case (state_r)
      ENGINE_LOAD: fetch_index = start_pc_r;
      ENGINE_ENTER: fetch_index = start_pc_r + 1'b1;
      default: fetch_index = switch_element ? pc_r + UCODE_ADDR_W'(2) : pc_r + 1'b1;
    endcase
  end

  assign o_fetch_addr = fetch_index;
  assign fetched = builtin_r ? builtin_instr(fetch_index) : i_fetch_instr;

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

  // background
  always_comb begin
    case (background_r)
      BG_CHECKERBOARD: invert = row_r[0] ^ col_r[0];
      BG_ROW_STRIPE: invert = row_r[0];
      BG_COLUMN_STRIPE: invert = col_r[0];
      default: invert = 1'b0;
    endcase
    invert = invert ^ cur_r.polarity[op_r];
  end

  // address and operation step
  always_comb begin
    row_nxt = row_r;
    col_nxt = col_r;
    op_nxt  = op_r;
    if (state_r == ENGINE_ENTER) begin
      op_nxt  = '0;
      row_nxt = next_r.down ? row_max_r : '0;
      col_nxt = next_r.down ? col_max_r : '0;
    end else if (issue) begin
      if (!op_last) begin
        op_nxt = op_r + 1'b1;
      end else begin
        op_nxt = '0;
        if (switch_element) begin
          row_nxt = next_r.down ? row_max_r : '0;
          col_nxt = next_r.down ? col_max_r : '0;
        end else if (!address_last) begin
          case ({
            cur_r.down, fast_row_r
          })
            2'b00: begin
              if (col_r == col_max_r) begin
                col_nxt = '0;
                row_nxt = row_r + 1'b1;
              end else begin
                col_nxt = col_r + 1'b1;
              end
            end
            2'b01: begin
              if (row_r == row_max_r) begin
                row_nxt = '0;
                col_nxt = col_r + 1'b1;
              end else begin
                row_nxt = row_r + 1'b1;
              end
            end
            2'b10: begin
              if (col_r == '0) begin
                col_nxt = col_max_r;
                row_nxt = row_r - 1'b1;
              end else begin
                col_nxt = col_r - 1'b1;
              end
            end
            default: begin
              if (row_r == '0) begin
                row_nxt = row_max_r;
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

  // state machine
  assign end_push = (state_r == ENGINE_DRAIN && inflight_r == '0 && !abort_r && !parity_r && room)
    || (state_r == ENGINE_END_PUSH && room);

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
        state_nxt = (abort_r || next_error_r) ? ENGINE_DRAIN : ENGINE_RUN;
      end
      ENGINE_RUN: begin
        if (abort_r || (element_end && !switch_element)) begin
          state_nxt = ENGINE_DRAIN;
        end
      end
      ENGINE_DRAIN: begin
        if (inflight_r == '0) begin
          if (abort_r || parity_r) begin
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
      pc_r <= '0;
      op_r <= '0;
      row_r <= '0;
      col_r <= '0;
      inflight_r <= '0;
      abort_r <= 1'b0;
      parity_r <= 1'b0;
      parity_fault_r <= 1'b0;
      mismatch_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      op_r <= op_nxt;
      row_r <= row_nxt;
      col_r <= col_nxt;
      inflight_r <= inflight_r + QUEUE_COUNT_W'(issue && op_read) - QUEUE_COUNT_W'(i_retire);
      parity_fault_r <= 1'b0;
      if (state_r == ENGINE_IDLE && i_start_valid) begin
        macro_r <= fields.first_macro;
        abort_r <= 1'b0;
        parity_r <= 1'b0;
        mismatch_r <= 1'b0;
      end else begin
        if (abort_window && i_abort) begin
          abort_r <= 1'b1;
        end
        if (i_word_fail) begin
          mismatch_r <= 1'b1;
        end
        if ((state_r == ENGINE_ENTER && next_error_r && !abort_r)
            || (element_end && !cur_last && next_error_r)) begin
          parity_r <= 1'b1;
          parity_fault_r <= 1'b1;
        end
        if (state_r == ENGINE_MACRO_WAIT && i_repair_valid && !abort_r
            && macro_r != last_macro_r) begin
          macro_r <= macro_r + 1'b1;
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

  // first failing read
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      detail_valid_r   <= 1'b0;
      detail_macro_r   <= '0;
      detail_address_r <= '0;
      detail_low_bit_r <= '0;
      detail_count_r   <= '0;
    end else if (state_r == ENGINE_IDLE && i_start_valid) begin
      detail_valid_r   <= 1'b0;
      detail_macro_r   <= '0;
      detail_address_r <= '0;
      detail_low_bit_r <= '0;
      detail_count_r   <= '0;
    end else if (i_fail_valid && !detail_valid_r) begin
      detail_valid_r   <= 1'b1;
      detail_macro_r   <= i_fail_macro;
      detail_address_r <= i_fail_address;
      detail_low_bit_r <= i_fail_low_bit;
      detail_count_r   <= i_fail_count;
    end
  end

  // operation stage
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mem_en_r <= 1'b0;
      mem_we_r <= 1'b0;
      read_r <= 1'b0;
      invert_r <= 1'b0;
      sel_r <= '0;
      addr_r <= '0;
    end else begin
      mem_en_r <= issue;
      mem_we_r <= issue && !op_read;
      read_r <= issue && op_read;
      invert_r <= invert;
      sel_r <= macro_r;
      addr_r <= MEM_ADDR_WIDTH'(row_r << column_bits_r) | MEM_ADDR_WIDTH'(col_r);
    end
  end

  // odd data bits
  function automatic logic [MEM_DATA_WIDTH-1:0] odd_bits();
    logic [MEM_DATA_WIDTH-1:0] bits;
    for (int bit_index = 0; bit_index < MEM_DATA_WIDTH; bit_index++) begin
      bits[bit_index] = bit_index % 2 == 1;
    end
    return bits;
  endfunction

  localparam logic [MEM_DATA_WIDTH-1:0] ODD_BITS = odd_bits();

  assign alternate_bits = ODD_BITS & {MEM_DATA_WIDTH{alternate_r}};

  assign o_bound = run_active;
  assign o_group = group_r;
  assign o_mem_en = mem_en_r;
  assign o_mem_we = mem_we_r;
  assign o_mem_sel = sel_r;
  assign o_mem_addr = addr_r;
  assign o_mem_wdata = (alternate_bits ^ {MEM_DATA_WIDTH{invert_r}}) & mask_r
      & {MEM_DATA_WIDTH{mem_we_r}};
  assign o_issue_read = read_r;
  assign o_issue_invert = invert_r;
  assign o_latency = latency_r;
  assign o_alternate = alternate_r;
  assign o_mask = mask_r;

  // fail queue entries
  assign o_end_push = end_push;

  always_comb begin
    o_end_entry = '0;
    o_end_entry.kind = state_r == ENGINE_END_PUSH ? FAIL_RUN_END : FAIL_MACRO_END;
    o_end_entry.macro = macro_r;
    o_end_entry.run_passed = !mismatch_r && !abort_r && !parity_r;
    o_end_entry.run_failed = mismatch_r || parity_r;
  end

  // completion
  always_comb begin
    detail = '0;
    detail.macro = detail_macro_r;
    detail.address = $bits(detail.address)'(detail_address_r);
    detail.low_bit = detail_low_bit_r;
    detail.fail_bits = detail_count_r;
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
    fields.address_bits,
    cur_r.reserved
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
`endif

endmodule
