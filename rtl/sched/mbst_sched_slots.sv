module mbst_sched_slots
  import mbst_pkg::*;
#(
    parameter int SUM_W = BUDGET_W + 1
) (
    input logic i_clk,
    input logic i_rst_n,

    // run start, a first run from the window or a second run from the retry path
    input logic i_start,
    input logic i_start_retry,
    input logic [SLOT_W-1:0] i_start_slot,
    input logic [ENTRY_W-1:0] i_start_entry,
    input test_kind_e i_start_kind,
    input logic [PART_W-1:0] i_start_target,
    input logic [WEIGHT_W-1:0] i_start_weight,
    input logic i_start_at_speed,
    input logic i_start_retry_enable,

    // first run ended, a second run follows
    input logic i_retry,
    input logic [SLOT_W-1:0] i_retry_slot,
    input cause_e i_retry_cause,

    // last run ended, or a retry was dropped
    input logic i_release,
    input logic [SLOT_W-1:0] i_release_slot,
    input logic i_cancel,
    input logic [SLOT_W-1:0] i_cancel_slot,

    // abort sources
    input logic [NUM_SLOTS-1:0] i_watchdog_expired,
    input logic i_lock_lost,
    input logic i_lock_timeout,
    input logic i_clksel_timeout,
    input logic [NUM_PARTITIONS-1:0] i_quiesce_lost,
    output logic [NUM_SLOTS-1:0] o_abort,

    // run state
    output logic [NUM_SLOTS-1:0] o_busy,
    output logic [NUM_SLOTS-1:0] o_retry_pending,
    output logic [NUM_SLOTS-1:0][ENTRY_W-1:0] o_entry,
    output logic [NUM_SLOTS-1:0] o_run,
    output test_kind_e [NUM_SLOTS-1:0] o_kind,
    output logic [NUM_SLOTS-1:0][PART_W-1:0] o_target,
    output logic [NUM_SLOTS-1:0] o_at_speed,
    output logic [NUM_SLOTS-1:0] o_retry_enable,
    output cause_e [NUM_SLOTS-1:0] o_cause,
    output logic [NUM_PARTITIONS-1:0] o_partition_running,
    output logic [NUM_ENGINES-1:0] o_engine_busy,
    output logic o_idle,
    output logic o_engine_free,
    output logic [ENGINE_W-1:0] o_free_engine,
    output logic [SUM_W-1:0] o_weight_sum,
    output logic o_lock_hold,
    output logic o_parity_error
);

  // per-slot registers
  logic [NUM_SLOTS-1:0] busy_r;
  logic [NUM_SLOTS-1:0] pending_r;
  logic [NUM_SLOTS-1:0][ENTRY_W-1:0] entry_r;
  logic [NUM_SLOTS-1:0] run_r;
  test_kind_e [NUM_SLOTS-1:0] kind_r;
  logic [NUM_SLOTS-1:0][PART_W-1:0] target_r;
  logic [NUM_SLOTS-1:0][WEIGHT_W-1:0] weight_r;
  logic [NUM_SLOTS-1:0] at_speed_r;
  logic [NUM_SLOTS-1:0] retry_enable_r;
  cause_e [NUM_SLOTS-1:0] cause_r;
  logic [NUM_SLOTS-1:0] abort_r;
  logic [NUM_PARTITIONS-1:0] partition_running_r;

  // slot summary for dispatch
  logic [NUM_SLOTS-1:0] busy_nxt;
  logic [ENGINE_W-1:0] free_engine_nxt;
  logic idle_r;
  logic engines_full_r;
  logic [ENGINE_W-1:0] free_engine_r;

  // running weight with parity
  logic [SUM_W-1:0] weight_sum_r;
  logic weight_parity_r;
  logic weight_check_r;
  logic weight_check_seen_r;
  logic [SUM_W-1:0] weight_base;
  logic [SUM_W-1:0] weight_add;
  logic [SUM_W-1:0] weight_sub;
  logic [SUM_W-1:0] weight_sum_nxt;

  logic [NUM_SLOTS-1:0] running;
  logic [NUM_SLOTS-1:0] lock_abort;
  cause_e [NUM_SLOTS-1:0] abort_cause;
  logic first_start;
  logic release_partition;
  logic cancel_partition;

  assign first_start = i_start && !i_start_retry;
  assign release_partition = i_release &&
      (kind_r[i_release_slot] == KIND_LBIST || kind_r[i_release_slot] == KIND_MBIST);
  assign cancel_partition = i_cancel &&
      (kind_r[i_cancel_slot] == KIND_LBIST || kind_r[i_cancel_slot] == KIND_MBIST);

  // abort routing
  // Causes seen in the same cycle are ranked: quiesce loss, lock loss,
  // clock-select timeout, lock timeout, then the watchdog, so the watchdog,
  // the only retried one, never hides an environment failure.
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_abort
    logic partition_kind;
    logic at_speed_lbist;

    assign running[slot]  = busy_r[slot] && !pending_r[slot];
    assign partition_kind = kind_r[slot] == KIND_LBIST || kind_r[slot] == KIND_MBIST;
    assign at_speed_lbist = kind_r[slot] == KIND_LBIST && at_speed_r[slot];

    always_comb begin
      if (partition_kind && i_quiesce_lost[target_r[slot]]) begin
        abort_cause[slot] = CAUSE_QUIESCE_LOSS;
      end else if (at_speed_lbist && i_lock_lost) begin
        abort_cause[slot] = CAUSE_LOCK_LOSS;
      end else if (at_speed_lbist && i_clksel_timeout) begin
        abort_cause[slot] = CAUSE_CLKSEL_TIMEOUT;
      end else if (at_speed_lbist && i_lock_timeout) begin
        abort_cause[slot] = CAUSE_LOCK_TIMEOUT;
      end else if (i_watchdog_expired[slot]) begin
        abort_cause[slot] = CAUSE_WATCHDOG;
      end else begin
        abort_cause[slot] = CAUSE_NONE;
      end
    end

    always_comb begin
      if (i_start && i_start_slot == SLOT_W'(slot)) begin
        busy_nxt[slot] = 1'b1;
      end else if (i_retry && i_retry_slot == SLOT_W'(slot)) begin
        busy_nxt[slot] = busy_r[slot];
      end else if ((i_release && i_release_slot == SLOT_W'(slot)) ||
                   (i_cancel && i_cancel_slot == SLOT_W'(slot))) begin
        busy_nxt[slot] = 1'b0;
      end else begin
        busy_nxt[slot] = busy_r[slot];
      end
    end

    assign lock_abort[slot] = busy_r[slot] && at_speed_lbist &&
        (cause_r[slot] == CAUSE_LOCK_LOSS || cause_r[slot] == CAUSE_LOCK_TIMEOUT ||
         cause_r[slot] == CAUSE_CLKSEL_TIMEOUT);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        busy_r[slot]         <= 1'b0;
        pending_r[slot]      <= 1'b0;
        entry_r[slot]        <= '0;
        run_r[slot]          <= 1'b0;
        kind_r[slot]         <= KIND_LBIST;
        target_r[slot]       <= '0;
        weight_r[slot]       <= '0;
        at_speed_r[slot]     <= 1'b0;
        retry_enable_r[slot] <= 1'b0;
        cause_r[slot]        <= CAUSE_NONE;
        abort_r[slot]        <= 1'b0;
      end else begin
        busy_r[slot]  <= busy_nxt[slot];
        abort_r[slot] <= running[slot] && abort_cause[slot] != CAUSE_NONE;

        if (i_start && i_start_slot == SLOT_W'(slot)) begin
          pending_r[slot] <= 1'b0;
          cause_r[slot]   <= CAUSE_NONE;
          if (i_start_retry) begin
            run_r[slot] <= 1'b1;
          end else begin
            run_r[slot]          <= 1'b0;
            entry_r[slot]        <= i_start_entry;
            kind_r[slot]         <= i_start_kind;
            target_r[slot]       <= i_start_target;
            weight_r[slot]       <= i_start_weight;
            at_speed_r[slot]     <= i_start_at_speed;
            retry_enable_r[slot] <= i_start_retry_enable;
          end
        end else if (i_retry && i_retry_slot == SLOT_W'(slot)) begin
          // the first run's cause is kept for a retry that cannot start
          pending_r[slot] <= 1'b1;
          cause_r[slot]   <= i_retry_cause;
        end else if ((i_release && i_release_slot == SLOT_W'(slot)) ||
                     (i_cancel && i_cancel_slot == SLOT_W'(slot))) begin
          pending_r[slot] <= 1'b0;
          cause_r[slot]   <= CAUSE_NONE;
        end else if (running[slot] && cause_r[slot] == CAUSE_NONE) begin
          cause_r[slot] <= abort_cause[slot];
        end
      end
    end
  end

  // partitions in test
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      partition_running_r <= '0;
    end else begin
      if (release_partition) begin
        partition_running_r[target_r[i_release_slot]] <= 1'b0;
      end
      if (cancel_partition) begin
        partition_running_r[target_r[i_cancel_slot]] <= 1'b0;
      end
      if (first_start && (i_start_kind == KIND_LBIST || i_start_kind == KIND_MBIST)) begin
        partition_running_r[i_start_target] <= 1'b1;
      end
    end
  end

  // slot summary
  // Registered from the next busy state, so the flops hold exactly what trees
  // over the busy flops would give. Scan could not control those trees.
  always_comb begin
    free_engine_nxt = '0;
    for (int engine = NUM_ENGINES - 1; engine >= 0; engine--) begin
      if (!busy_nxt[SLOT_ENGINE_BASE+engine]) begin
        free_engine_nxt = ENGINE_W'(engine);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      idle_r         <= 1'b1;
      engines_full_r <= 1'b0;
      free_engine_r  <= '0;
    end else begin
      idle_r         <= !(|busy_nxt);
      engines_full_r <= &busy_nxt[SLOT_ENGINE_BASE+:NUM_ENGINES];
      free_engine_r  <= free_engine_nxt;
    end
  end

  // running weight
  // With no run in progress the sum restarts from zero, so a corrupted sum
  // cannot hold off dispatch for the rest of the session.
  assign weight_base = idle_r ? '0 : weight_sum_r;
  assign weight_add = first_start ? SUM_W'(i_start_weight) : '0;
  // Both release sources select their weight from registered slot numbers and
  // only gate it late, because the dropped-retry decision is near the end of
  // the cycle.
  assign weight_sub = (i_release ? SUM_W'(weight_r[i_release_slot]) : '0) |
      (i_cancel ? SUM_W'(weight_r[i_cancel_slot]) : '0);
  assign weight_sum_nxt = weight_base + weight_add - weight_sub;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      weight_sum_r        <= '0;
      weight_parity_r     <= 1'b0;
      weight_check_r      <= 1'b0;
      weight_check_seen_r <= 1'b0;
    end else begin
      weight_sum_r        <= weight_sum_nxt;
      weight_parity_r     <= ^weight_sum_nxt;
      weight_check_r      <= (^weight_sum_r) != weight_parity_r;
      weight_check_seen_r <= weight_check_r;
    end
  end

  assign o_abort = abort_r;
  assign o_busy = busy_r;
  assign o_retry_pending = pending_r;
  assign o_entry = entry_r;
  assign o_run = run_r;
  assign o_kind = kind_r;
  assign o_target = target_r;
  assign o_at_speed = at_speed_r;
  assign o_retry_enable = retry_enable_r;
  assign o_cause = cause_r;
  assign o_partition_running = partition_running_r;
  assign o_engine_busy = busy_r[SLOT_ENGINE_BASE+:NUM_ENGINES];
  assign o_idle = idle_r;
  assign o_engine_free = !engines_full_r;
  assign o_free_engine = free_engine_r;
  assign o_weight_sum = weight_sum_r;
  assign o_lock_hold = |lock_abort;
  assign o_parity_error = weight_check_r && !weight_check_seen_r;

`ifndef SYNTHESIS
  // The simulator can show a clock edge at time zero, before the testbench
  // drives reset, so the checks wait for that first step to pass.
  logic checking;

  assign checking = i_rst_n && $time != 0;

  logic [SUM_W+4:0] busy_weight;
  logic [NUM_PARTITIONS-1:0][NUM_SLOTS-1:0] on_partition;

  always_comb begin
    busy_weight  = '0;
    on_partition = '0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      if (busy_r[slot]) begin
        busy_weight = busy_weight + (SUM_W + 5)'(weight_r[slot]);
        if (kind_r[slot] == KIND_LBIST || kind_r[slot] == KIND_MBIST) begin
          on_partition[target_r[slot]][slot] = 1'b1;
        end
      end
    end
  end

  // the slot summary follows the busy flops
  assert property (@(posedge i_clk) disable iff (!checking) idle_r == !(|busy_r));
  assert property (@(posedge i_clk) disable iff (!checking)
      engines_full_r == &busy_r[SLOT_ENGINE_BASE+:NUM_ENGINES]);
  assert property (@(posedge i_clk) disable iff (!checking)
      !engines_full_r |-> !busy_r[SLOT_W'(SLOT_ENGINE_BASE)+SLOT_W'(free_engine_r)]);
  for (genvar engine = 0; engine < NUM_ENGINES - 1; engine++) begin : g_lowest
    assert property (@(posedge i_clk) disable iff (!checking)
        !engines_full_r && ENGINE_W'(engine) < free_engine_r |-> busy_r[SLOT_ENGINE_BASE+engine]);
  end

  // the running sum is the weight of the busy slots
  assert property (@(posedge i_clk) disable iff (!checking)
      (SUM_W + 5)'(weight_sum_r) == busy_weight);

  // one test per partition, so LBIST p and MBIST of group p never run together
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_exclusive
    assert property (@(posedge i_clk) disable iff (!checking) $onehot0(on_partition[partition]));
    assert property (@(posedge i_clk) disable iff (!checking)
        partition_running_r[partition] == |on_partition[partition]);
  end

  // LBIST of partition p never overlaps MBIST of group p
  for (genvar partition = 0; partition < NUM_PARTITIONS; partition++) begin : g_lbist_mbist
    logic group_busy;

    always_comb begin
      group_busy = 1'b0;
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        group_busy = group_busy || (busy_r[SLOT_ENGINE_BASE+engine] &&
            target_r[SLOT_ENGINE_BASE+engine] == PART_W'(partition));
      end
    end

    assert property (@(posedge i_clk) disable iff (!checking)
        !(busy_r[SLOT_LBIST_BASE+partition] && group_busy));
  end

  // slots carry their own kind
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_kind
    if (slot < SLOT_ENGINE_BASE) begin : g_lbist
      assert property (@(posedge i_clk) disable iff (!checking)
          busy_r[slot] |-> kind_r[slot] == KIND_LBIST && target_r[slot] == PART_W'(slot));
    end else if (slot < SLOT_OSC) begin : g_engine
      assert property (@(posedge i_clk) disable iff (!checking)
          busy_r[slot] |-> kind_r[slot] == KIND_MBIST);
    end else begin : g_osc
      assert property (@(posedge i_clk) disable iff (!checking)
          busy_r[slot] |-> (kind_r[slot] == KIND_TRIM || kind_r[slot] == KIND_TRACE));
    end
  end

  // events land on slots in the right state
  assert property (@(posedge i_clk) disable iff (!checking) first_start |-> !busy_r[i_start_slot]);
  assert property (@(posedge i_clk) disable iff (!checking)
      i_start && i_start_retry |-> pending_r[i_start_slot]);
  assert property (@(posedge i_clk) disable iff (!checking)
      i_retry |-> running[i_retry_slot] && !run_r[i_retry_slot]);
  assert property (@(posedge i_clk) disable iff (!checking) i_release |-> busy_r[i_release_slot]);
  assert property (@(posedge i_clk) disable iff (!checking)
      i_cancel |-> busy_r[i_cancel_slot] && pending_r[i_cancel_slot]);
  assert property (@(posedge i_clk) disable iff (!checking) !(i_release && i_cancel));
  assert property (@(posedge i_clk) disable iff (!checking)
      i_start && i_retry |-> i_start_slot != i_retry_slot);
  assert property (@(posedge i_clk) disable iff (!checking)
      i_start && i_release |-> i_start_slot != i_release_slot);
  assert property (@(posedge i_clk) disable iff (!checking)
      i_retry && i_release |-> i_retry_slot != i_release_slot);
`endif

endmodule
