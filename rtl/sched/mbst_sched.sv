module mbst_sched
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input config_t i_config,
    input online_cmd_t i_online_cmd,

    // schedule load
    input logic i_sched_write,
    input logic [ENTRY_W-1:0] i_sched_write_index,
    input test_desc_t i_sched_write_desc,
    input boot_status_t i_boot_status,
    input logic i_repair_ready,

    // slots
    output logic [NUM_SLOTS-1:0] o_start_valid,
    output slot_start_t o_start,
    output logic [NUM_SLOTS-1:0] o_abort,
    input logic [NUM_SLOTS-1:0] i_done_valid,
    output logic [NUM_SLOTS-1:0] o_done_ready,
    input slot_done_t [NUM_SLOTS-1:0] i_done,

    // abort sources
    input logic [NUM_SLOTS-1:0] i_watchdog_expired,
    input logic i_lock_lost,
    input logic i_lock_timeout,
    input logic i_clksel_timeout,
    input logic [NUM_PARTITIONS-1:0] i_quiesce_lost,
    input logic [NUM_PARTITIONS-1:0] i_quiesce_timeout,
    input logic [NUM_PARTITIONS-1:0] i_capture_stuck,

    // partitions
    output logic [NUM_PARTITIONS-1:0] o_window_request,
    input logic [NUM_PARTITIONS-1:0] i_window_open,
    output logic [NUM_PARTITIONS-1:0] o_partition_busy,
    output logic o_session_online,
    output logic o_session_end,
    output logic [NUM_PARTITIONS-1:0] o_partition_failed,
    output logic [NUM_PARTITIONS-1:0] o_partition_tested,
    input logic i_release_done,

    // result queue
    output logic o_push_valid,
    output result_record_t o_push_record,
    input logic [RQ_LEVEL_W-1:0] i_rq_level,

    // session status
    output session_state_e o_session_state,
    output logic [ONLINE_TARGET_W-1:0] o_session_target,
    output logic o_session_done,

    // scan dumps
    output logic o_dump_arm_valid,
    output logic [PART_W-1:0] o_dump_arm_partition,
    output logic [PATTERN_W-1:0] o_dump_arm_interval,
    input logic [NUM_PARTITIONS-1:0] i_dump_pending,
    input dump_result_t [NUM_PARTITIONS-1:0] i_dump_result,
    output logic o_dump_end_request,
    input logic i_dump_end_clear,

    output fault_vec_t o_fault_events
);

  localparam int WINDOW_DEPTH = 4;
  localparam int PASS_LIMIT = 4;
  localparam int POSITION_W = $clog2(WINDOW_DEPTH);
  localparam int FILL_W = $clog2(WINDOW_DEPTH + 1);
  localparam int PASS_W = $clog2(PASS_LIMIT + 1);
  localparam int SUM_W = BUDGET_W + 1;
  localparam int WORD_W = DESC_W + 1;
  localparam int SCAN_W = ENTRY_W + 1;

  // session
  session_state_e state_r;
  session_state_e state_nxt;
  logic session_online_r;
  logic [ONLINE_TARGET_W-1:0] session_target_r;
  logic session_end_r;
  logic session_done_r;
  logic [SCAN_W-1:0] entries_r;
  logic [SCAN_W-1:0] scan_r;
  logic active_r;
  logic session_start;
  logic online_start;
  logic online_accept;
  logic end_now;
  logic done_now;
  logic drained;
  logic end_request;
  logic scan_done;

  // schedule RAM
  logic write_r;
  logic [ENTRY_W-1:0] write_index_r;
  test_desc_t write_desc_r;
  logic ram_en;
  logic [ENTRY_W-1:0] ram_addr;
  logic [WORD_W-1:0] ram_wdata;
  logic [WORD_W-1:0] ram_rdata;

  // read pipeline, address stage then data stage
  logic read1_valid_r;
  logic read1_retry_r;
  logic [ENTRY_W-1:0] read1_entry_r;
  logic [SLOT_W-1:0] read1_slot_r;
  logic read2_valid_r;
  logic read2_retry_r;
  logic [ENTRY_W-1:0] read2_entry_r;
  logic [SLOT_W-1:0] read2_slot_r;
  test_desc_t read2_desc_r;
  logic read2_desc_xor_r;
  logic read2_error_r;
  logic refill_read;
  logic retry_read;
  logic [FILL_W-1:0] refill_inflight;
  logic retry_inflight;
  logic refill_arrive;
  logic refill_match;

  // window and evaluation
  logic [WINDOW_DEPTH-1:0] window_valid;
  test_desc_t [WINDOW_DEPTH-1:0] window_desc;
  logic [WINDOW_DEPTH-1:0][ENTRY_W-1:0] window_entry;
  logic [WINDOW_DEPTH-1:0] window_bad;
  logic [WINDOW_DEPTH-1:0][PASS_W-1:0] window_pass;
  logic [FILL_W-1:0] window_fill;
  logic window_parity_error;
  test_kind_e [WINDOW_DEPTH-1:0] window_kind;
  logic [WINDOW_DEPTH-1:0][PART_W-1:0] window_target;
  logic [WINDOW_DEPTH-1:0][WEIGHT_W-1:0] window_weight;
  logic [WINDOW_DEPTH-1:0] window_at_speed;
  logic [WINDOW_DEPTH-1:0] verdict_ready;
  logic [WINDOW_DEPTH-1:0] verdict_skip;
  cause_e [WINDOW_DEPTH-1:0] verdict_cause;
  logic [NUM_PARTITIONS-1:0] window_want;

  // slot state
  logic [NUM_SLOTS-1:0] slot_busy;
  logic [NUM_SLOTS-1:0] slot_pending;
  logic [NUM_SLOTS-1:0][ENTRY_W-1:0] slot_entry;
  logic [NUM_SLOTS-1:0] slot_run;
  test_kind_e [NUM_SLOTS-1:0] slot_kind;
  logic [NUM_SLOTS-1:0][PART_W-1:0] slot_target;
  logic [NUM_SLOTS-1:0] slot_at_speed;
  logic [NUM_SLOTS-1:0] slot_retry_enable;
  logic [NUM_SLOTS-1:0] slot_stuck;
  cause_e [NUM_SLOTS-1:0] slot_cause;
  logic [NUM_PARTITIONS-1:0] partition_running;
  logic [NUM_ENGINES-1:0] engine_busy;
  logic slots_idle;
  logic engine_free;
  logic [SUM_W-1:0] weight_sum;
  logic lock_hold;
  logic slots_parity_error;

  // dispatch
  logic lock_event_now;
  logic lock_event_r;
  logic [NUM_PARTITIONS-1:0] quiesce_event_now;
  logic [NUM_PARTITIONS-1:0] quiesce_event_r;
  logic [NUM_PARTITIONS-1:0] stuck_event_now;
  logic [NUM_PARTITIONS-1:0] stuck_event_r;
  logic [WINDOW_DEPTH-1:0] window_held;
  logic issued_r;
  logic issue_open;
  logic [POSITION_W-1:0] pick;
  logic pick_found;
  logic pick_held;
  test_desc_t pick_desc;
  logic [ENTRY_W-1:0] pick_entry;
  logic pick_skip;
  logic pick_partition;
  logic dispatch;
  logic dispatch_skip;
  logic dispatch_start;
  logic [ENGINE_W-1:0] free_engine;
  logic [SLOT_W-1:0] dispatch_slot;
  logic [NUM_SLOTS-1:0] start_valid_r;
  slot_start_t start_r;

  // retry path
  logic [NUM_SLOTS-1:0] retry_candidates;
  logic [SLOT_W-1:0] retry_pick;
  logic retry_arrive;
  logic [SLOT_W-1:0] retry_slot;
  logic retry_partition;
  logic [PART_W-1:0] retry_target;
  logic retry_quiesce;
  cause_e retry_quiesce_cause;
  logic retry_defer;
  logic retry_cancel;
  logic retry_issue;
  result_status_e cancel_status;
  cause_e cancel_cause;
  logic [DETAIL_W-1:0] retry_detail;

  // records
  logic record_busy;
  logic [SLOT_W-1:0] record_slot;
  logic record_retry;
  cause_e record_retry_cause;
  logic [DETAIL_W-1:0] record_retry_detail;
  logic record_release;
  logic record_timed_out;
  test_kind_e record_timed_out_kind;
  logic [PART_W-1:0] record_timed_out_target;
  logic side_record_valid;
  result_record_t side_record;
  fault_vec_t record_events;

  // bookkeeping
  logic [RQ_LEVEL_W-1:0] reservations_r;
  logic [RQ_LEVEL_W-1:0] reservations_nxt;
  logic reservations_held;
  logic reservation_parity_r;
  logic reservation_check_r;
  logic reservation_check_seen_r;
  logic [NUM_PARTITIONS-1:0] target_timed_out_r;
  logic osc_timed_out_r;
  logic [NUM_PARTITIONS-1:0] capture_stuck_r;
  logic [NUM_PARTITIONS-1:0] quiesce_mark_r;
  logic [NUM_PARTITIONS-1:0] quiesce_loss_r;
  logic [NUM_PARTITIONS-1:0] window_request_r;
  logic [NUM_PARTITIONS-1:0] tested_r;
  logic [NUM_PARTITIONS-1:0] failed_r;
  logic parity_fault_r;

  logic unused_inputs;

  // session state machine
  assign online_accept = ONLINE_EN && i_online_cmd.valid &&
      (i_online_cmd.target < ONLINE_TARGET_W'(NUM_PARTITIONS) ||
       (OSC_EN && i_online_cmd.target == ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK)));
  assign scan_done = scan_r >= entries_r;
  assign drained = scan_done && !read1_valid_r && !read2_valid_r && window_fill == '0 &&
      slots_idle && !record_busy && !o_push_valid;

  // a drained session ends once the dump unit has no burst in flight
  assign end_request = (state_r == SESSION_OFFLINE || state_r == SESSION_ONLINE) && drained;

  always_comb begin
    state_nxt = state_r;
    session_start = 1'b0;
    online_start = 1'b0;
    end_now = 1'b0;
    done_now = 1'b0;
    case (state_r)
      SESSION_RESET: state_nxt = SESSION_BOOT;
      SESSION_BOOT: begin
        if (i_boot_status.done && i_repair_ready) begin
          if (i_boot_status.bypass) begin
            state_nxt = SESSION_CLOSING;
            end_now   = 1'b1;
          end else begin
            state_nxt = SESSION_OFFLINE;
            session_start = 1'b1;
          end
        end
      end
      SESSION_OFFLINE, SESSION_ONLINE: begin
        if (end_request && i_dump_end_clear) begin
          state_nxt = SESSION_CLOSING;
          end_now   = 1'b1;
        end
      end
      SESSION_CLOSING: begin
        if (i_release_done) begin
          state_nxt = SESSION_IDLE;
          done_now  = 1'b1;
        end
      end
      SESSION_IDLE: begin
        if (online_accept) begin
          state_nxt = SESSION_ONLINE;
          session_start = 1'b1;
          online_start = 1'b1;
        end
      end
      default: state_nxt = SESSION_IDLE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= SESSION_RESET;
      active_r         <= 1'b0;
      session_online_r <= 1'b0;
      session_target_r <= '0;
      session_end_r    <= 1'b0;
      session_done_r   <= 1'b0;
      entries_r        <= '0;
      scan_r           <= '0;
    end else begin
      state_r        <= state_nxt;
      // kept in its own flop, which scan sets more often than a state decode
      active_r       <= state_nxt == SESSION_OFFLINE || state_nxt == SESSION_ONLINE;
      session_end_r  <= end_now;
      session_done_r <= done_now;
      if (session_start) begin
        session_online_r <= online_start;
        entries_r <= i_boot_status.entries > SCAN_W'(MAX_ENTRIES) ? SCAN_W'(MAX_ENTRIES) :
            i_boot_status.entries;
        scan_r <= '0;
      end else if (refill_read) begin
        scan_r <= scan_r + SCAN_W'(1);
      end
      if (online_start) begin
        session_target_r <= i_online_cmd.target;
      end
      if (done_now) begin
        session_online_r <= 1'b0;
      end
    end
  end

  // schedule RAM, one entry and an even parity bit per word
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_r <= 1'b0;
    end else begin
      write_r <= i_sched_write;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_sched_write) begin
      write_index_r <= i_sched_write_index;
      write_desc_r  <= i_sched_write_desc;
    end
  end

  assign ram_en = write_r || retry_read || refill_read;
  assign ram_wdata = {^write_desc_r, write_desc_r};

  always_comb begin
    if (write_r) begin
      ram_addr = write_index_r;
    end else if (retry_read) begin
      ram_addr = slot_entry[retry_pick];
    end else begin
      ram_addr = scan_r[ENTRY_W-1:0];
    end
  end

  mbst_ram_1p #(
      .WIDTH(WORD_W),
      .DEPTH(MAX_ENTRIES)
  ) u_ram (
      .i_clk(i_clk),
      .i_en(ram_en),
      .i_we(write_r),
      .i_addr(ram_addr),
      .i_wdata(ram_wdata),
      .o_rdata(ram_rdata)
  );

  // read pipeline
  // A retry read has the port before the refill. Refill reads are issued
  // only while the window has room for every read in flight.
  assign retry_inflight = (read1_valid_r && read1_retry_r) || (read2_valid_r && read2_retry_r);
  assign refill_inflight = FILL_W'(read1_valid_r && !read1_retry_r) +
      FILL_W'(read2_valid_r && !read2_retry_r);

  assign retry_read = active_r && |retry_candidates && !retry_inflight && !write_r;
  assign refill_read = active_r && !scan_done && !write_r && !retry_read &&
      (window_fill + refill_inflight) < FILL_W'(WINDOW_DEPTH);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      read1_valid_r <= 1'b0;
      read1_retry_r <= 1'b0;
      read2_valid_r <= 1'b0;
      read2_retry_r <= 1'b0;
    end else begin
      read1_valid_r <= retry_read || refill_read;
      read1_retry_r <= retry_read;
      read2_valid_r <= read1_valid_r;
      read2_retry_r <= read1_retry_r;
    end
  end

  always_ff @(posedge i_clk) begin
    read1_entry_r <= ram_addr;
    read1_slot_r  <= retry_pick;
    if (read1_valid_r) begin
      read2_entry_r    <= read1_entry_r;
      read2_slot_r     <= read1_slot_r;
      read2_desc_r     <= test_desc_t'(ram_rdata[DESC_W-1:0]);
      read2_desc_xor_r <= ^ram_rdata[DESC_W-1:0];
      read2_error_r    <= ^ram_rdata;
    end
  end

  // session filter
  always_comb begin
    if (!session_online_r) begin
      refill_match = read2_desc_r.common.offline;
    end else if (session_target_r == ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK)) begin
      refill_match = read2_desc_r.common.online &&
          (read2_desc_r.common.kind == KIND_TRIM || read2_desc_r.common.kind == KIND_TRACE);
    end else begin
      refill_match = read2_desc_r.common.online &&
          (read2_desc_r.common.kind == KIND_LBIST || read2_desc_r.common.kind == KIND_MBIST) &&
          read2_desc_r.common.target == session_target_r[PART_W-1:0];
    end
  end

  assign refill_arrive = read2_valid_r && !read2_retry_r;

  // lookahead window
  mbst_sched_window #(
      .DEPTH(WINDOW_DEPTH),
      .PASS_LIMIT(PASS_LIMIT)
  ) u_window (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_clear(session_start),
      .i_insert(refill_arrive && refill_match),
      .i_insert_desc(read2_desc_r),
      .i_insert_entry(read2_entry_r),
      .i_insert_parity(read2_desc_xor_r ^ (^read2_entry_r)),
      .i_insert_bad(read2_error_r),
      .i_remove(dispatch),
      .i_remove_position(pick),
      .o_valid(window_valid),
      .o_desc(window_desc),
      .o_entry(window_entry),
      .o_bad(window_bad),
      .o_pass_count(window_pass),
      .o_fill(window_fill),
      .o_parity_error(window_parity_error)
  );

  for (genvar position = 0; position < WINDOW_DEPTH; position++) begin : g_fields
    assign window_kind[position] = window_desc[position].common.kind;
    assign window_target[position] = window_desc[position].common.target;
    assign window_weight[position] = window_desc[position].common.weight;
    assign window_at_speed[position] = window_desc[position].fields.lbist.at_speed;
  end

  mbst_sched_eval #(
      .OSC_EN(OSC_EN),
      .DEPTH(WINDOW_DEPTH),
      .PASS_LIMIT(PASS_LIMIT),
      .SUM_W(SUM_W)
  ) u_eval (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(window_valid),
      .i_kind(window_kind),
      .i_target(window_target),
      .i_weight(window_weight),
      .i_at_speed(window_at_speed),
      .i_bad(window_bad),
      .i_pass_count(window_pass),
      .i_budget(i_config.budget),
      .i_weight_sum(weight_sum),
      .i_rq_level(i_rq_level),
      .i_reservations(reservations_r),
      .i_any_busy(!slots_idle),
      .i_partition_running(partition_running),
      .i_engine_free(engine_free),
      .i_osc_busy(slot_busy[SLOT_OSC]),
      .i_lock_hold(lock_hold),
      .i_window_open(i_window_open),
      .i_target_timed_out(target_timed_out_r),
      .i_osc_timed_out(osc_timed_out_r),
      .i_capture_stuck(capture_stuck_r),
      .i_quiesce_mark(quiesce_mark_r),
      .i_quiesce_loss(quiesce_loss_r),
      .o_ready(verdict_ready),
      .o_skip(verdict_skip),
      .o_skip_cause(verdict_cause),
      .o_window_want(window_want)
  );

  // dispatch
  // Verdicts are a cycle old, so a candidate that an event of this or the last
  // cycle concerns is held until a fresh verdict is ready. Holding only those
  // keeps an OR of all 51 event inputs, which scan cannot set low, out of the
  // dispatch path.
  assign lock_event_now = i_lock_lost || i_lock_timeout || i_clksel_timeout;
  assign quiesce_event_now = i_quiesce_lost | i_quiesce_timeout;
  assign stuck_event_now = i_capture_stuck & ~capture_stuck_r;

  for (genvar position = 0; position < WINDOW_DEPTH; position++) begin : g_held
    logic partition_kind;
    logic at_speed_lbist;

    assign partition_kind = window_kind[position] == KIND_LBIST ||
        window_kind[position] == KIND_MBIST;
    assign at_speed_lbist = window_kind[position] == KIND_LBIST && window_at_speed[position];
    assign window_held[position] = (partition_kind &&
        (quiesce_event_now[window_target[position]] || quiesce_event_r[window_target[position]])) ||
        (window_kind[position] == KIND_LBIST &&
         (stuck_event_now[window_target[position]] || stuck_event_r[window_target[position]])) ||
        (at_speed_lbist && (lock_event_now || lock_event_r));
  end

  assign issue_open = active_r && !issued_r && !retry_inflight;

  always_comb begin
    pick = '0;
    pick_found = 1'b0;
    for (int position = WINDOW_DEPTH - 1; position >= 0; position--) begin
      if (verdict_ready[position]) begin
        pick = POSITION_W'(position);
        pick_found = 1'b1;
      end
    end
  end

  assign pick_desc = window_desc[pick];
  assign pick_entry = window_entry[pick];
  assign pick_skip = verdict_skip[pick];
  assign pick_held = window_held[pick];
  assign pick_partition = pick_desc.common.kind == KIND_LBIST ||
      pick_desc.common.kind == KIND_MBIST;

  // a skip record waits while a completion holds the push path
  assign dispatch = issue_open && pick_found && !pick_held && !(pick_skip && record_busy);
  assign dispatch_skip = dispatch && pick_skip;
  assign dispatch_start = dispatch && !pick_skip;

  always_comb begin
    case (pick_desc.common.kind)
      KIND_LBIST: dispatch_slot = SLOT_W'(SLOT_LBIST_BASE) + SLOT_W'(pick_desc.common.target);
      KIND_MBIST: dispatch_slot = SLOT_W'(SLOT_ENGINE_BASE) + SLOT_W'(free_engine);
      default: dispatch_slot = SLOT_W'(SLOT_OSC);
    endcase
  end

  // retry path
  // Pending retries of at-speed LBIST wait while a lock event is being
  // handled, because the clock unit takes a new request only after every
  // requester has dropped.
  assign retry_candidates = slot_pending & ~(slot_at_speed &{NUM_SLOTS{lock_hold || lock_event_r}});

  always_comb begin
    retry_pick = '0;
    for (int slot = NUM_SLOTS - 1; slot >= 0; slot--) begin
      if (retry_candidates[slot]) begin
        retry_pick = SLOT_W'(slot);
      end
    end
  end

  assign retry_arrive = read2_valid_r && read2_retry_r;
  assign retry_slot = read2_slot_r;
  assign retry_partition = slot_kind[retry_slot] == KIND_LBIST ||
      slot_kind[retry_slot] == KIND_MBIST;
  assign retry_target = slot_target[retry_slot];
  assign retry_quiesce = retry_partition &&
      (quiesce_mark_r[retry_target] || i_quiesce_lost[retry_target]);
  assign retry_quiesce_cause = (quiesce_mark_r[retry_target] && !quiesce_loss_r[retry_target]) ?
      CAUSE_QUIESCE_TIMEOUT : CAUSE_QUIESCE_LOSS;

  // A retry whose descriptor reads back with bad parity, or whose partition
  // lost its quiesce in the gap, ends with the first run's outcome and detail.
  assign retry_cancel = retry_arrive && (read2_error_r || retry_quiesce);
  assign retry_defer = retry_arrive && !retry_cancel && slot_at_speed[retry_slot] &&
      (lock_hold || lock_event_now || lock_event_r);
  assign retry_issue = retry_arrive && !retry_cancel && !retry_defer;

  always_comb begin
    if (read2_error_r) begin
      cancel_status = slot_cause[retry_slot] == CAUSE_WATCHDOG ? STATUS_TIMEOUT : STATUS_FAIL;
      cancel_cause  = slot_cause[retry_slot];
    end else begin
      cancel_status = STATUS_FAIL;
      cancel_cause  = retry_quiesce_cause;
    end
  end

  // start bus
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      start_valid_r   <= '0;
      issued_r        <= 1'b0;
      lock_event_r    <= 1'b0;
      quiesce_event_r <= '0;
      stuck_event_r   <= '0;
    end else begin
      start_valid_r <= '0;
      if (dispatch_start) begin
        start_valid_r[dispatch_slot] <= 1'b1;
      end else if (retry_issue) begin
        start_valid_r[retry_slot] <= 1'b1;
      end
      issued_r        <= dispatch || retry_issue;
      lock_event_r    <= lock_event_now;
      quiesce_event_r <= quiesce_event_now;
      stuck_event_r   <= stuck_event_now;
    end
  end

  always_ff @(posedge i_clk) begin
    if (dispatch_start) begin
      start_r.entry  <= pick_entry;
      start_r.run    <= 1'b0;
      start_r.online <= session_online_r;
      start_r.desc   <= pick_desc;
    end else if (retry_issue) begin
      start_r.entry  <= read2_entry_r;
      start_r.run    <= 1'b1;
      start_r.online <= session_online_r;
      start_r.desc   <= read2_desc_r;
    end
  end

  // run state
  mbst_sched_slots #(
      .SUM_W(SUM_W)
  ) u_slots (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start(dispatch_start || retry_issue),
      .i_start_retry(retry_issue),
      .i_start_slot(retry_issue ? retry_slot : dispatch_slot),
      .i_start_entry(pick_entry),
      .i_start_kind(pick_desc.common.kind),
      .i_start_target(pick_partition ? pick_desc.common.target : '0),
      .i_start_weight(pick_desc.common.weight),
      .i_start_at_speed(pick_desc.common.kind == KIND_LBIST && pick_desc.fields.lbist.at_speed),
      .i_start_retry_enable(pick_desc.common.retry),
      .i_retry(record_retry),
      .i_retry_slot(record_slot),
      .i_retry_cause(record_retry_cause),
      .i_release(record_release),
      .i_release_slot(record_slot),
      .i_cancel(retry_cancel),
      .i_cancel_slot(retry_slot),
      .i_watchdog_expired(i_watchdog_expired),
      .i_lock_lost(i_lock_lost),
      .i_lock_timeout(i_lock_timeout),
      .i_clksel_timeout(i_clksel_timeout),
      .i_quiesce_lost(i_quiesce_lost),
      .o_abort(o_abort),
      .o_busy(slot_busy),
      .o_retry_pending(slot_pending),
      .o_entry(slot_entry),
      .o_run(slot_run),
      .o_kind(slot_kind),
      .o_target(slot_target),
      .o_at_speed(slot_at_speed),
      .o_retry_enable(slot_retry_enable),
      .o_cause(slot_cause),
      .o_partition_running(partition_running),
      .o_engine_busy(engine_busy),
      .o_idle(slots_idle),
      .o_engine_free(engine_free),
      .o_free_engine(free_engine),
      .o_weight_sum(weight_sum),
      .o_lock_hold(lock_hold),
      .o_parity_error(slots_parity_error)
  );

  // records from skips and dropped retries
  always_comb begin
    side_record = '0;
    side_record.online = session_online_r;
    if (retry_cancel) begin
      side_record.entry  = slot_entry[retry_slot];
      side_record.kind   = slot_kind[retry_slot];
      side_record.target = retry_target;
      side_record.status = cancel_status;
      side_record.runs   = 2'd1;
      side_record = record_with_cause(side_record, cancel_cause);
      side_record.detail = retry_detail;
    end else begin
      side_record.entry  = pick_entry;
      side_record.kind   = pick_desc.common.kind;
      side_record.target = pick_partition ? pick_desc.common.target : '0;
      side_record.status = STATUS_SKIPPED;
      side_record.runs   = 2'd0;
      side_record = record_with_cause(side_record, verdict_cause[pick]);
    end
  end

  assign side_record_valid = dispatch_skip || retry_cancel;

  mbst_sched_record #(
      .REPAIR_EN(REPAIR_EN),
      .OSC_EN(OSC_EN)
  ) u_record (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_online(session_online_r),
      .i_done_valid(i_done_valid),
      .o_done_ready(o_done_ready),
      .i_done(i_done),
      .i_hold(retry_read),
      .i_slot_entry(slot_entry),
      .i_slot_run(slot_run),
      .i_slot_retry_enable(slot_retry_enable),
      .i_slot_stuck(slot_stuck),
      .i_slot_kind(slot_kind),
      .i_slot_target(slot_target),
      .i_slot_cause(slot_cause),
      .o_busy(record_busy),
      .o_slot(record_slot),
      .o_retry(record_retry),
      .o_retry_cause(record_retry_cause),
      .o_retry_detail(record_retry_detail),
      .o_release(record_release),
      .o_timed_out(record_timed_out),
      .o_timed_out_kind(record_timed_out_kind),
      .o_timed_out_target(record_timed_out_target),
      .i_dump_pending(i_dump_pending),
      .i_dump_result(i_dump_result),
      .o_arm_valid(o_dump_arm_valid),
      .o_arm_partition(o_dump_arm_partition),
      .o_arm_interval(o_dump_arm_interval),
      .i_record_valid(side_record_valid),
      .i_record(side_record),
      .o_push_valid(o_push_valid),
      .o_push_record(o_push_record),
      .o_fault_events(record_events)
  );

  // first-run details
  // A slot's detail is written when its retry is granted and read with the
  // retry descriptor. The read word stays on the output until the retry
  // arrives, because no other retry read is issued while one is in flight.
  mbst_ram_1r1w #(
      .WIDTH(DETAIL_W),
      .DEPTH(NUM_SLOTS)
  ) u_detail (
      .i_clk(i_clk),
      .i_we(record_retry),
      .i_waddr(record_slot),
      .i_wdata(record_retry_detail),
      .i_re(retry_read),
      .i_raddr(retry_pick),
      .o_rdata(retry_detail)
  );

  // result reservations
  // A reservation is taken at dispatch and returned in the push cycle, when the
  // queue level counts the record. It lives in a busy slot, in the completion
  // register or in the push register, so the count restarts from zero in any
  // cycle that finds all three empty. This drops an upset of the count in a
  // session, which would otherwise stop every dispatch.
  assign reservations_held = !slots_idle || record_busy || o_push_valid;
  assign reservations_nxt = !active_r ? '0 :
      (reservations_held ? reservations_r : '0) + RQ_LEVEL_W'(dispatch) -
      RQ_LEVEL_W'(o_push_valid);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reservations_r           <= '0;
      reservation_parity_r     <= 1'b0;
      reservation_check_r      <= 1'b0;
      reservation_check_seen_r <= 1'b0;
    end else begin
      reservations_r           <= reservations_nxt;
      reservation_parity_r     <= ^reservations_nxt;
      reservation_check_r      <= (^reservations_r) != reservation_parity_r;
      reservation_check_seen_r <= reservation_check_r;
    end
  end

  // stuck capture channels
  // The marks outlive the session, because a stuck channel is only freed by a
  // cold reset.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_stuck_r <= '0;
    end else begin
      capture_stuck_r <= capture_stuck_r | i_capture_stuck;
    end
  end

  always_comb begin
    slot_stuck = '0;
    slot_stuck[SLOT_LBIST_BASE+:NUM_PARTITIONS] = capture_stuck_r;
  end

  // session marks and partition status
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      target_timed_out_r <= '0;
      osc_timed_out_r    <= 1'b0;
      quiesce_mark_r     <= '0;
      quiesce_loss_r     <= '0;
      window_request_r   <= '0;
      tested_r           <= '0;
      failed_r           <= '0;
    end else if (session_start) begin
      target_timed_out_r <= '0;
      osc_timed_out_r    <= 1'b0;
      quiesce_mark_r     <= '0;
      quiesce_loss_r     <= '0;
      window_request_r   <= '0;
      tested_r           <= '0;
      failed_r           <= '0;
    end else begin
      if (record_timed_out) begin
        if (record_timed_out_kind == KIND_LBIST || record_timed_out_kind == KIND_MBIST) begin
          target_timed_out_r[record_timed_out_target] <= 1'b1;
        end else begin
          osc_timed_out_r <= 1'b1;
        end
      end
      if (retry_cancel && cancel_status == STATUS_TIMEOUT) begin
        if (retry_partition) begin
          target_timed_out_r[retry_target] <= 1'b1;
        end else begin
          osc_timed_out_r <= 1'b1;
        end
      end

      if (active_r) begin
        for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
          if (!quiesce_mark_r[partition] &&
              (i_quiesce_lost[partition] || i_quiesce_timeout[partition])) begin
            quiesce_mark_r[partition] <= 1'b1;
            quiesce_loss_r[partition] <= i_quiesce_lost[partition];
          end
        end
      end

      if (end_now) begin
        window_request_r <= '0;
      end else if (active_r) begin
        window_request_r <= window_request_r | window_want;
      end

      if (dispatch_start && pick_partition) begin
        tested_r[pick_desc.common.target] <= 1'b1;
      end

      if (o_push_valid && (o_push_record.kind == KIND_LBIST || o_push_record.kind == KIND_MBIST) &&
          (o_push_record.status == STATUS_FAIL || o_push_record.status == STATUS_TIMEOUT)) begin
        failed_r[o_push_record.target] <= 1'b1;
      end
    end
  end

  // parity faults
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      parity_fault_r <= 1'b0;
    end else begin
      parity_fault_r <= (read2_valid_r && read2_error_r) || window_parity_error ||
          slots_parity_error || (reservation_check_r && !reservation_check_seen_r);
    end
  end

  always_comb begin
    o_fault_events = record_events;
    o_fault_events[FAULT_PARITY] = record_events[FAULT_PARITY] || parity_fault_r;
  end

  // outputs
  assign o_start_valid = start_valid_r;
  assign o_start = start_r;
  assign o_window_request = window_request_r;
  assign o_partition_busy = partition_running;
  assign o_session_online = session_online_r;
  assign o_session_end = session_end_r;
  assign o_partition_failed = failed_r;
  assign o_partition_tested = tested_r;
  assign o_session_state = state_r;
  assign o_session_target = session_target_r;
  assign o_session_done = session_done_r;
  assign o_dump_end_request = end_request;

  assign unused_inputs = ^{i_config, i_boot_status};

`ifndef SYNTHESIS
  // The simulator can show a clock edge at time zero, before the testbench
  // drives reset, so the checks wait for that first step to pass.
  logic checking;

  assign checking = i_rst_n && $time != 0;

  logic [MAX_ENTRIES-1:0] outstanding_r;
  logic [RQ_LEVEL_W:0] outstanding_count;
  logic reservation_mismatch;
  logic reservation_upset_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      outstanding_r <= '0;
    end else begin
      if (o_push_valid) begin
        outstanding_r[o_push_record.entry] <= 1'b0;
      end
      if (dispatch) begin
        outstanding_r[pick_entry] <= 1'b1;
      end
    end
  end

  // An upset count is exempt from the match until the cycle after it is rebuilt.
  assign reservation_mismatch = (^reservations_r) != reservation_parity_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      reservation_upset_r <= 1'b0;
    end else if (!active_r || !reservations_held) begin
      reservation_upset_r <= 1'b0;
    end else if (reservation_mismatch) begin
      reservation_upset_r <= 1'b1;
    end
  end

  always_comb begin
    outstanding_count = '0;
    for (int entry = 0; entry < MAX_ENTRIES; entry++) begin
      outstanding_count = outstanding_count + (RQ_LEVEL_W + 1)'(outstanding_r[entry]);
    end
  end

  assert property (@(posedge i_clk) disable iff (!checking)
      active_r == (state_r == SESSION_OFFLINE || state_r == SESSION_ONLINE));

  // one record per dispatched entry
  assert property (@(posedge i_clk) disable iff (!checking) dispatch |-> !outstanding_r[pick_entry]);
  assert property (@(posedge i_clk) disable iff (!checking)
      o_push_valid |-> outstanding_r[o_push_record.entry]);
  assert property (@(posedge i_clk) disable iff (!checking) o_session_end |-> outstanding_r == '0);
  assert property (@(posedge i_clk) disable iff (!checking)
      !reservation_upset_r && !reservation_mismatch |->
      (RQ_LEVEL_W + 1)'(reservations_r) == outstanding_count);

  // running weights within the budget
  assert property (@(posedge i_clk) disable iff (!checking) weight_sum <= SUM_W'(i_config.budget));

  // no push into a full queue
  assert property (@(posedge i_clk) disable iff (!checking)
      o_push_valid |-> i_rq_level < RQ_LEVEL_W'(RQ_DEPTH));

  // starts are one-hot, at most one every second cycle, and only to idle slots
  assert property (@(posedge i_clk) disable iff (!checking) $onehot0(o_start_valid));
  assert property (@(posedge i_clk) disable iff (!checking) |o_start_valid |=> !(|o_start_valid));
  assert property (@(posedge i_clk) disable iff (!checking)
      dispatch_start |-> !slot_busy[dispatch_slot]);
  assert property (@(posedge i_clk) disable iff (!checking) (o_start_valid & i_done_valid) == '0);
  assert property (@(posedge i_clk) disable iff (!checking) dispatch || retry_issue |=> !dispatch);

  // the oldest entries go first
  for (genvar position = 1; position < WINDOW_DEPTH; position++) begin : g_fair
    for (genvar older = 0; older < position; older++) begin : g_older
      assert property (@(posedge i_clk) disable iff (!checking)
          dispatch && pick == POSITION_W'(position) |-> window_pass[older] < PASS_W'(PASS_LIMIT));
    end
  end

  // a march test always finds an engine
  assert property (@(posedge i_clk) disable iff (!checking)
      dispatch_start && pick_desc.common.kind == KIND_MBIST |-> !(&engine_busy));

  // the RAM port serves one request a cycle
  assert property (@(posedge i_clk) disable iff (!checking) !(write_r && (retry_read || refill_read)));
  assert property (@(posedge i_clk) disable iff (!checking) !(retry_read && refill_read));
  assert property (@(posedge i_clk) disable iff (!checking)
      refill_arrive && refill_match |-> window_fill - FILL_W'(dispatch) < FILL_W'(WINDOW_DEPTH));

  // boot loads the schedule before the first session
  assert property (@(posedge i_clk) disable iff (!checking)
      i_sched_write |-> state_r == SESSION_RESET || state_r == SESSION_BOOT);

  // session end only once everything has finished
  assert property (@(posedge i_clk) disable iff (!checking)
      o_session_end |-> !(|slot_busy) && !(|o_done_ready) && reservations_r == '0);

  // a channel sticks only in a run of its own LBIST, and stays stuck
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_stuck
    assert property (@(posedge i_clk) disable iff (!checking)
        stuck_event_now[partition] |-> slot_busy[SLOT_LBIST_BASE+partition]);
    assert property (@(posedge i_clk) disable iff (!checking)
        capture_stuck_r[partition] |-> i_capture_stuck[partition]);

    // no LBIST run, first or second, starts on a stuck channel
    assert property (@(posedge i_clk) disable iff (!checking)
        o_start_valid[SLOT_LBIST_BASE+partition] |-> !capture_stuck_r[partition]);
  end

  // no retry after a capture timeout, or once the channel is stuck
  assert property (@(posedge i_clk) disable iff (!checking)
      record_retry |-> record_retry_cause != CAUSE_CAPTURE_TIMEOUT && !slot_stuck[record_slot]);
`endif

endmodule
