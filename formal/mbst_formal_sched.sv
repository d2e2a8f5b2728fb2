module mbst_formal_sched
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1,
    parameter bit RETRY_ENV = 1'b0
) (
    input logic                              i_clk,
    input logic                              i_rst_n,
    input config_t                           i_config,
    input online_cmd_t                       i_online_cmd,
    input logic                              i_sched_write,
    input logic         [       ENTRY_W-1:0] i_sched_write_index,
    input test_desc_t                        i_sched_write_desc,
    input boot_status_t                      i_boot_status,
    input logic                              i_repair_ready,
    input logic         [     NUM_SLOTS-1:0] i_done_valid,
    input slot_done_t   [     NUM_SLOTS-1:0] i_done,
    input logic         [     NUM_SLOTS-1:0] i_watchdog_expired,
    input logic                              i_lock_lost,
    input logic                              i_lock_timeout,
    input logic                              i_clksel_timeout,
    input logic         [NUM_PARTITIONS-1:0] i_quiesce_lost,
    input logic         [NUM_PARTITIONS-1:0] i_quiesce_timeout,
    input logic         [NUM_PARTITIONS-1:0] i_capture_stuck,
    input logic         [NUM_PARTITIONS-1:0] i_window_open,
    input logic                              i_release_done,
    input logic                              i_pop,
    input logic         [    RQ_LEVEL_W-1:0] i_initial_level,
    input logic         [NUM_PARTITIONS-1:0] i_dump_pending,
    input dump_result_t [NUM_PARTITIONS-1:0] i_dump_result,
    input logic                              i_dump_end_clear
);

  localparam int SUM_W = BUDGET_W + 1;
  localparam int TAKEN_W = SLOT_W + 1;
  localparam logic [RQ_LEVEL_W-1:0] DEPTH = RQ_LEVEL_W'(RQ_DEPTH);

  logic           [      NUM_SLOTS-1:0] start_valid;
  slot_start_t                          start;
  logic           [      NUM_SLOTS-1:0] abort;
  logic           [      NUM_SLOTS-1:0] done_ready;
  logic           [ NUM_PARTITIONS-1:0] window_request;
  logic           [ NUM_PARTITIONS-1:0] partition_busy;
  logic                                 session_online;
  logic                                 session_end;
  logic           [ NUM_PARTITIONS-1:0] partition_failed;
  logic           [ NUM_PARTITIONS-1:0] partition_tested;
  logic                                 push_valid;
  result_record_t                       push_record;
  logic           [     RQ_LEVEL_W-1:0] rq_level;
  session_state_e                       session_state;
  logic           [ONLINE_TARGET_W-1:0] session_target;
  logic                                 session_done;
  fault_vec_t                           fault_events;
  logic                                 sched_write;
  logic                                 dump_arm_valid;
  logic           [         PART_W-1:0] dump_arm_partition;
  logic           [      PATTERN_W-1:0] dump_arm_interval;
  logic                                 dump_end_request;

  // The proof ties the schedule write off, so the RAM keeps its arbitrary
  // first content and the solver sees no write path.
`ifdef FORMAL
  assign sched_write = 1'b0;
`else
  assign sched_write = i_sched_write;
`endif

  mbst_sched #(
      .ONLINE_EN(ONLINE_EN),
      .REPAIR_EN(REPAIR_EN),
      .OSC_EN   (OSC_EN)
  ) u_dut (
      .i_clk               (i_clk),
      .i_rst_n             (i_rst_n),
      .i_config            (i_config),
      .i_online_cmd        (i_online_cmd),
      .i_sched_write       (sched_write),
      .i_sched_write_index (i_sched_write_index),
      .i_sched_write_desc  (i_sched_write_desc),
      .i_boot_status       (i_boot_status),
      .i_repair_ready      (i_repair_ready),
      .o_start_valid       (start_valid),
      .o_start             (start),
      .o_abort             (abort),
      .i_done_valid        (i_done_valid),
      .o_done_ready        (done_ready),
      .i_done              (i_done),
      .i_watchdog_expired  (i_watchdog_expired),
      .i_lock_lost         (i_lock_lost),
      .i_lock_timeout      (i_lock_timeout),
      .i_clksel_timeout    (i_clksel_timeout),
      .i_quiesce_lost      (i_quiesce_lost),
      .i_quiesce_timeout   (i_quiesce_timeout),
      .i_capture_stuck     (i_capture_stuck),
      .o_window_request    (window_request),
      .i_window_open       (i_window_open),
      .o_partition_busy    (partition_busy),
      .o_session_online    (session_online),
      .o_session_end       (session_end),
      .o_partition_failed  (partition_failed),
      .o_partition_tested  (partition_tested),
      .i_release_done      (i_release_done),
      .o_push_valid        (push_valid),
      .o_push_record       (push_record),
      .i_rq_level          (rq_level),
      .o_session_state     (session_state),
      .o_session_target    (session_target),
      .o_session_done      (session_done),
      .o_dump_arm_valid    (dump_arm_valid),
      .o_dump_arm_partition(dump_arm_partition),
      .o_dump_arm_interval (dump_arm_interval),
      .i_dump_pending      (i_dump_pending),
      .i_dump_result       (i_dump_result),
      .o_dump_end_request  (dump_end_request),
      .i_dump_end_clear    (i_dump_end_clear),
      .o_fault_events      (fault_events)
  );


  // result queue level
  // The queue may hold records of an earlier session, so it starts at any level.
  logic [RQ_LEVEL_W-1:0] level_r;
  logic                  pop_taken;

  assign pop_taken = i_pop && level_r != '0;
  assign rq_level  = level_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      level_r <= i_initial_level;
    end else begin
      level_r <= level_r + RQ_LEVEL_W'(push_valid) - RQ_LEVEL_W'(pop_taken);
    end
  end

  // slots in use
  // A slot is taken by the start of a first run and given back by the record
  // of its entry, so a failed first run keeps it through the retry. The sums
  // are kept as running totals, updated at each start and record.
  logic                                          checking_r;
  logic       [     NUM_SLOTS-1:0]               taken_r;
  logic       [     NUM_SLOTS-1:0][ ENTRY_W-1:0] taken_entry_r;
  logic       [     NUM_SLOTS-1:0][WEIGHT_W-1:0] taken_weight_r;
  logic       [     NUM_SLOTS-1:0][  PART_W-1:0] taken_target_r;
  test_kind_e [     NUM_SLOTS-1:0]               taken_kind_r;
  logic       [     NUM_SLOTS-1:0]               running_r;
  logic       [     NUM_SLOTS-1:0]               retried_r;
  logic       [     NUM_SLOTS-1:0]               record_match;
  logic       [     NUM_SLOTS-1:0]               skip_match;
  logic       [     NUM_SLOTS-1:0]               retry_allowed;
  logic       [   MAX_ENTRIES-1:0]               seen_r;
  logic       [NUM_PARTITIONS-1:0]               lbist_taken_r;
  logic       [NUM_PARTITIONS-1:0]               group_taken_r;
  logic       [         SUM_W-1:0]               weight_r;
  logic       [       TAKEN_W-1:0]               count_r;
  logic                                          first_start;
  logic                                          start_partition;
  logic                                          start_engine;
  logic                                          in_session;
  logic                                          retry_start;
  logic                                          run_record;
  logic                                          skip_record;
  logic                                          record_taken;
  logic       [        SLOT_W-1:0]               record_slot;
  logic                                          record_engine;
  logic                                          record_lbist;
  logic       [        PART_W-1:0]               record_target;
  logic       [         SUM_W-1:0]               weight_nxt;
  logic       [       TAKEN_W-1:0]               count_nxt;

  // signals the properties do not use, some read by the environment or the testbench
  logic                                          unused_signals;

  assign unused_signals = ^{
    start.online,
    abort,
    window_request,
    partition_busy,
    session_online,
    partition_failed,
    partition_tested,
    push_record.detail,
    push_record.reserved,
    push_record.online,
    push_record.cause_high,
    push_record.cause_low,
    push_record.status,
    session_state,
    session_target,
    session_done,
    fault_events,
    running_r,
    dump_arm_interval
  };

  assign in_session = session_state == SESSION_OFFLINE || session_state == SESSION_ONLINE;
  assign first_start = |start_valid && !start.run;
  assign retry_start = |start_valid && start.run;
  assign run_record = push_valid && push_record.runs != 2'd0;
  assign skip_record = push_valid && push_record.runs == 2'd0;
  assign start_engine = start.desc.common.kind == KIND_MBIST;
  assign start_partition = start.desc.common.kind == KIND_LBIST || start_engine;

  always_comb begin
    record_slot = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (record_match[slot]) begin
        record_slot = SLOT_W'(slot);
      end
    end
  end

  assign record_taken = |record_match;
  assign record_lbist = record_slot < SLOT_W'(SLOT_ENGINE_BASE);
  assign record_engine = !record_lbist && record_slot < SLOT_W'(SLOT_OSC);
  assign record_target = record_lbist || record_engine ? taken_target_r[record_slot] : '0;

  assign weight_nxt = weight_r + (first_start ? SUM_W'(start.desc.common.weight) : '0) -
      (record_taken ? SUM_W'(taken_weight_r[record_slot]) : '0);
  assign count_nxt = count_r + TAKEN_W'(first_start) - TAKEN_W'(record_taken);

  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    assign record_match[slot] = run_record && taken_r[slot] &&
        push_record.entry == taken_entry_r[slot];
    assign skip_match[slot] = skip_record && taken_r[slot] &&
        push_record.entry == taken_entry_r[slot];
    assign retry_allowed[slot] = taken_r[slot] && !retried_r[slot] && !running_r[slot] &&
        start.entry == taken_entry_r[slot];

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        taken_r[slot]   <= 1'b0;
        running_r[slot] <= 1'b0;
        retried_r[slot] <= 1'b0;
      end else begin
        if (start_valid[slot] && !start.run) begin
          taken_r[slot]   <= 1'b1;
          retried_r[slot] <= 1'b0;
        end else if (record_match[slot]) begin
          taken_r[slot] <= 1'b0;
        end
        if (start_valid[slot] && start.run) begin
          retried_r[slot] <= 1'b1;
        end
        if (start_valid[slot]) begin
          running_r[slot] <= 1'b1;
        end else if (i_done_valid[slot] && done_ready[slot]) begin
          running_r[slot] <= 1'b0;
        end
      end
    end

    always_ff @(posedge i_clk) begin
      if (start_valid[slot] && !start.run) begin
        taken_entry_r[slot]  <= start.entry;
        taken_weight_r[slot] <= start.desc.common.weight;
        taken_target_r[slot] <= start.desc.common.target;
        taken_kind_r[slot]   <= start.desc.common.kind;
      end
    end
  end

  // entries dispatched in this session, by their start or skip record
  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !in_session) begin
      seen_r <= '0;
    end else begin
      if (first_start) begin
        seen_r[start.entry] <= 1'b1;
      end
      if (skip_record) begin
        seen_r[push_record.entry] <= 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r    <= 1'b0;
      weight_r      <= '0;
      count_r       <= '0;
      lbist_taken_r <= '0;
      group_taken_r <= '0;
    end else begin
      checking_r <= 1'b1;
      weight_r   <= weight_nxt;
      count_r    <= count_nxt;
      if (record_taken && record_lbist) begin
        lbist_taken_r[taken_target_r[record_slot]] <= 1'b0;
      end
      if (record_taken && record_engine) begin
        group_taken_r[taken_target_r[record_slot]] <= 1'b0;
      end
      if (first_start && start_partition && !start_engine) begin
        lbist_taken_r[start.desc.common.target] <= 1'b1;
      end
      if (first_start && start_engine) begin
        group_taken_r[start.desc.common.target] <= 1'b1;
      end
    end
  end

  // scan dumps: the pending dumps and the end request of the last cycle
  logic [NUM_PARTITIONS-1:0] dump_pending_r;
  logic                      end_cleared_r;
  logic                      end_in_session_r;
  logic [NUM_PARTITIONS-1:0] lbist_done_ready;
  logic [NUM_PARTITIONS-1:0] lbist_running;
  logic [NUM_PARTITIONS-1:0] lbist_retried;

  assign lbist_done_ready = done_ready[SLOT_LBIST_BASE+:NUM_PARTITIONS];
  assign lbist_running = running_r[SLOT_LBIST_BASE+:NUM_PARTITIONS];
  assign lbist_retried = retried_r[SLOT_LBIST_BASE+:NUM_PARTITIONS];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dump_pending_r   <= '0;
      end_cleared_r    <= 1'b0;
      end_in_session_r <= 1'b0;
    end else begin
      dump_pending_r   <= i_dump_pending;
      end_cleared_r    <= dump_end_request && i_dump_end_clear;
      end_in_session_r <= in_session;
    end
  end

  // immediate properties for the check
  always_comb begin
    if (checking_r && i_rst_n) begin
      // a dumping run's completion waits for its dump, and a session for the dump unit
      completion_after_dump : assert (!(|(lbist_done_ready & dump_pending_r)));
      end_after_dump_clear : assert (!(session_end && end_in_session_r && !end_cleared_r));
      dump_arm_between_runs :
      assert (!(dump_arm_valid &&
                (!lbist_taken_r[dump_arm_partition] ||
                 lbist_running[dump_arm_partition] || lbist_retried[dump_arm_partition])));

      // running weights within the budget
      weight_within_budget : assert (weight_r <= SUM_W'(i_config.budget));

      // one test per partition, so never LBIST of p with MBIST of group p
      one_test_per_partition :
      assert (!(first_start && start_partition &&
                (lbist_taken_r[start.desc.common.target] ||
                 group_taken_r[start.desc.common.target])));
      lbist_apart_from_mbist : assert (!(|(lbist_taken_r & group_taken_r)));

      // every dispatch holds a result reservation, so no push meets a full queue
      push_not_full : assert (!(push_valid && level_r >= DEPTH));
      reservations_fit :
      assert ((RQ_LEVEL_W + 1)'(level_r) + (RQ_LEVEL_W + 1)'(count_r) <=
              (RQ_LEVEL_W + 1)'(RQ_DEPTH));

      // one record per dispatched or skipped entry
      dispatch_once :
      assert (!((first_start && seen_r[start.entry]) ||
                (skip_record && seen_r[push_record.entry])));
      record_of_started : assert (!(run_record && !record_taken));
      record_of_skipped : assert (!(|skip_match));
      record_fields :
      assert (!(record_taken && (push_record.kind != taken_kind_r[record_slot] ||
                                 push_record.target != record_target)));
      records_before_end : assert (!(session_end && |taken_r));

      // at most two runs per entry
      retry_after_first_run : assert (!(retry_start && |(start_valid & ~retry_allowed)));
      record_counts_runs :
      assert (!(record_taken && push_record.runs != (retried_r[record_slot] ? 2'd2 : 2'd1)));
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // previous cycle of the environment inputs
  config_t                           config_r;
  boot_status_t                      boot_status_r;
  logic                              repair_ready_r;
  logic         [     NUM_SLOTS-1:0] done_valid_r;
  logic         [     NUM_SLOTS-1:0] done_ready_r;
  slot_done_t   [     NUM_SLOTS-1:0] done_r;
  logic         [NUM_PARTITIONS-1:0] capture_stuck_r;

  always_ff @(posedge i_clk) begin
    config_r        <= i_config;
    boot_status_r   <= i_boot_status;
    repair_ready_r  <= i_repair_ready;
    done_valid_r    <= i_done_valid;
    done_ready_r    <= done_ready;
    done_r          <= i_done;
    capture_stuck_r <= i_capture_stuck;
  end

  // environment
  // Reset comes first and is not repeated. The budget changes only at boot
  // and in the idle state. A slot completes only a run it was started on and
  // holds the completion until it is taken. The watchdog runs only on a
  // started slot. A capture channel sticks only in a run of its LBIST and
  // stays stuck.
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
      assume (i_initial_level <= DEPTH);
      assume (i_capture_stuck == '0);
    end else begin
      assume (i_rst_n);
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (capture_stuck_r[partition]) begin
          assume (i_capture_stuck[partition]);
        end else if (i_capture_stuck[partition]) begin
          assume (running_r[SLOT_LBIST_BASE+partition]);
        end
      end
      assume (i_boot_status == boot_status_r);
      assume (i_repair_ready == repair_ready_r);
      if (session_state != SESSION_RESET && session_state != SESSION_BOOT &&
          session_state != SESSION_IDLE) begin
        assume (i_config == config_r);
      end
    end
    // a dump is decided at the start of its run, so it never begins under a completion
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      if (i_dump_pending[partition] && (initial_r || !dump_pending_r[partition])) begin
        assume (lbist_running[partition] && !i_done_valid[SLOT_LBIST_BASE+partition]);
      end
    end
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (i_done_valid[slot] || i_watchdog_expired[slot]) begin
        assume (running_r[slot]);
      end
      if (!initial_r && done_valid_r[slot] && !done_ready_r[slot]) begin
        assume (i_done_valid[slot] && i_done[slot] == done_r[slot]);
      end
    end
  end

  // narrowed environment of the retry proof
  // One entry per session, no clock or quiesce events, an empty queue that
  // is not popped and zero details. The unrolled problem grows too fast past
  // 15 cycles without these limits.
  if (RETRY_ENV) begin : g_retry_env
    always_comb begin
      assume (i_boot_status.entries <= (ENTRY_W + 1)'(1));
      assume (!i_lock_lost && !i_lock_timeout && !i_clksel_timeout);
      assume (i_quiesce_lost == '0 && i_quiesce_timeout == '0);
      assume (i_capture_stuck == '0);
      assume (i_initial_level == '0 && !i_pop);
      assume (i_dump_pending == '0 && i_dump_end_clear);
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        assume (i_done[slot].detail == '0);
      end
    end
  end

  // reachability
  logic two_runs_recorded_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      two_runs_recorded_r <= 1'b0;
    end else if (record_taken && push_record.runs == 2'd2) begin
      two_runs_recorded_r <= 1'b1;
    end
  end

  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (retry_start);
      if (RETRY_ENV) begin
        cover (record_taken && push_record.runs == 2'd2);
        cover (session_end && two_runs_recorded_r);
      end else begin
        cover (count_r == TAKEN_W'(3));
        cover (count_r > TAKEN_W'(1) && weight_r == SUM_W'(i_config.budget));
        cover (push_valid && level_r == DEPTH - RQ_LEVEL_W'(1));
        cover (skip_record);
      end
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // budget, exclusion and reservations
  weight_within_budget_a :
  assert property (weight_r <= SUM_W'(i_config.budget));
  one_test_per_partition_a :
  assert property (first_start && start_partition |->
                   !lbist_taken_r[start.desc.common.target] &&
                   !group_taken_r[start.desc.common.target]);
  lbist_apart_from_mbist_a :
  assert property ((lbist_taken_r & group_taken_r) == '0);
  push_not_full_a :
  assert property (push_valid |-> level_r < DEPTH);
  reservations_fit_a :
  assert property ((RQ_LEVEL_W + 1)'(level_r) + (RQ_LEVEL_W + 1)'(count_r) <=
                   (RQ_LEVEL_W + 1)'(RQ_DEPTH));

  // records and runs
  dispatch_once_a :
  assert property ((first_start |-> !seen_r[start.entry]) and
                   (skip_record |-> !seen_r[push_record.entry]));
  record_of_started_a :
  assert property (run_record |-> record_taken);
  record_of_skipped_a :
  assert property (skip_match == '0);
  record_fields_a :
  assert property (record_taken |-> push_record.kind == taken_kind_r[record_slot] &&
                   push_record.target == record_target);
  records_before_end_a :
  assert property (session_end |-> taken_r == '0);
  retry_after_first_run_a :
  assert property (retry_start |-> (start_valid & ~retry_allowed) == '0);
  record_counts_runs_a :
  assert property (record_taken |-> push_record.runs == (retried_r[record_slot] ? 2'd2 : 2'd1));

  // scan dumps
  completion_after_dump_a :
  assert property ((lbist_done_ready & dump_pending_r) == '0);
  end_after_dump_clear_a :
  assert property (session_end && end_in_session_r |-> end_cleared_r);
  dump_arm_between_runs_a :
  assert property (dump_arm_valid |-> lbist_taken_r[dump_arm_partition] &&
                   !lbist_running[dump_arm_partition] && !lbist_retried[dump_arm_partition]);
`endif

endmodule
