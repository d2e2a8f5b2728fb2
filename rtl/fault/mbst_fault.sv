module mbst_fault
  import mbst_pkg::*;
#(
    parameter int BOOT_WATCHDOG_CYCLES = 1 << 20
) (
    input  logic                             i_clk,
    input  logic                             i_rst_n,
    input  config_t                          i_config,
    input  logic                             i_boot_done,
    input  logic                             i_fuse_load_done,
    output logic                             o_boot_watchdog_expired,
    input  logic        [     NUM_SLOTS-1:0] i_start_valid,
    input  slot_start_t                      i_start,
    input  logic        [     NUM_SLOTS-1:0] i_done_valid,
    output logic        [     NUM_SLOTS-1:0] o_watchdog_expired,
    input  logic        [NUM_PARTITIONS-1:0] i_lbist_held,
    input  fault_vec_t                       i_regs_events,
    input  fault_vec_t                       i_boot_events,
    input  fault_vec_t                       i_sched_events,
    input  fault_vec_t                       i_part_events,
    input  fault_vec_t                       i_clk_events,
    input  fault_vec_t                       i_march_events,
    input  fault_vec_t                       i_bira_events,
    input  fault_vec_t                       i_osc_events,
    input  fault_vec_t                       i_dump_events,
    input  fault_vec_t                       i_fault_clear,
    input  logic        [               1:0] i_inject_set,
    input  logic        [               1:0] i_inject_clear,
    input  logic                             i_event_clear,
    input  logic                             i_session_done,
    input  logic                             i_queue_alert,
    output fault_vec_t                       o_fault_status,
    output logic        [               1:0] o_inject_status,
    output logic                             o_session_event,
    output logic                             o_fault_rec,
    output logic                             o_fault_unrec,
    output logic                             o_irq
);

  localparam int BOOT_COUNT_W = $clog2(BOOT_WATCHDOG_CYCLES + 1);
  localparam logic [BOOT_COUNT_W-1:0] BOOT_COUNT_LAST = BOOT_COUNT_W'(BOOT_WATCHDOG_CYCLES - 1);

  // boot watchdog
  logic                          boot_running_r;
  logic       [BOOT_COUNT_W-1:0] boot_count_r;
  logic                          boot_expired_r;
  logic                          boot_event_r;
  logic                          boot_finished;
  logic                          boot_expire;

  // sticky state
  fault_vec_t                    events;
  fault_vec_t                    status_r;
  logic       [             1:0] inject_r;
  logic                          session_event_r;
  fault_vec_t                    class_recoverable;
  fault_vec_t                    class_unrecoverable;
  logic                          fault_rec_r;
  logic                          fault_unrec_r;
  logic                          irq_r;

  logic                          unused_start;
  logic                          unused_config;

  assign unused_start = ^{i_start.entry, i_start.run, i_start.online, i_start.desc.fields,
                          i_start.desc.common.reserved_seed, i_start.desc.common.seed_period_log,
                          i_start.desc.common.seed_count, i_start.desc.common.seed_base,
                          i_start.desc.common.weight,
                          i_start.desc.common.reserved_low, i_start.desc.common.dump,
                          i_start.desc.common.retry,
                          i_start.desc.common.online, i_start.desc.common.offline,
                          i_start.desc.common.target, i_start.desc.common.kind};
  assign unused_config = ^{i_config.budget, i_config.quiesce_debounce, i_config.quiesce_timeout,
                           i_config.lock_timeout, i_config.clksel_timeout, i_config.reset_policy,
                           i_config.queue_threshold, i_config.fuse_program_enable};

  // boot watchdog
  // It runs from reset until boot and fuse load have both finished. The
  // expiry comes BOOT_WATCHDOG_CYCLES cycles after reset and holds.
  assign boot_finished = i_boot_done && i_fuse_load_done;
  assign boot_expire = boot_running_r && !boot_finished && boot_count_r == BOOT_COUNT_LAST;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      boot_running_r <= 1'b1;
      boot_count_r   <= '0;
      boot_expired_r <= 1'b0;
      boot_event_r   <= 1'b0;
    end else begin
      boot_event_r <= boot_expire;
      if (boot_expire) begin
        boot_expired_r <= 1'b1;
      end
      if (boot_running_r) begin
        if (boot_finished || boot_expire) begin
          boot_running_r <= 1'b0;
        end
        boot_count_r <= boot_count_r + BOOT_COUNT_W'(1);
      end
    end
  end

  assign o_boot_watchdog_expired = boot_expired_r;

  // test watchdogs, paused in the held cycles of a dumping LBIST
  for (genvar slot = 0; slot < NUM_SLOTS; slot++) begin : g_slot
    logic pause;

    if (slot >= SLOT_LBIST_BASE && slot < SLOT_LBIST_BASE + NUM_PARTITIONS) begin : g_lbist
      assign pause = i_lbist_held[slot-SLOT_LBIST_BASE];
    end else begin : g_other
      assign pause = 1'b0;
    end

    mbst_slot_watchdog u_watchdog (
        .i_clk    (i_clk),
        .i_rst_n  (i_rst_n),
        .i_start  (i_start_valid[slot]),
        .i_bound  (i_start.desc.common.watchdog),
        .i_pause  (pause),
        .i_done   (i_done_valid[slot]),
        .o_expired(o_watchdog_expired[slot])
    );
  end

  // sticky status
  always_comb begin
    events = i_regs_events | i_boot_events | i_sched_events | i_part_events | i_clk_events |
        i_march_events | i_bira_events | i_osc_events | i_dump_events;
    events[FAULT_BOOT_WATCHDOG] = events[FAULT_BOOT_WATCHDOG] || boot_event_r;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      status_r        <= '0;
      inject_r        <= '0;
      session_event_r <= 1'b0;
    end else begin
      status_r        <= (status_r & ~i_fault_clear) | events;
      inject_r        <= (inject_r & ~i_inject_clear) | i_inject_set;
      session_event_r <= (session_event_r && !i_event_clear) || i_session_done;
    end
  end

  assign o_fault_status  = status_r;
  assign o_inject_status = inject_r;
  assign o_session_event = session_event_r;

  // classes and lines
  // Parity is unrecoverable whatever its class. The unused class code 3
  // drives no line.
  always_comb begin
    for (int source = 0; source < NUM_FAULT_SRC; source++) begin
      class_recoverable[source]   = i_config.fault_class[2*source+:2] == CLASS_RECOVERABLE;
      class_unrecoverable[source] = i_config.fault_class[2*source+:2] == CLASS_UNRECOVERABLE;
    end
    class_recoverable[FAULT_PARITY]   = 1'b0;
    class_unrecoverable[FAULT_PARITY] = 1'b1;
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fault_rec_r   <= 1'b0;
      fault_unrec_r <= 1'b0;
      irq_r         <= 1'b0;
    end else begin
      fault_rec_r <= |(status_r & class_recoverable) || inject_r[0];
      fault_unrec_r <= |(status_r & class_unrecoverable) || inject_r[1];
      irq_r         <= |(status_r & i_config.fault_irq_enable) ||
          (session_event_r && i_config.session_irq_enable) ||
          (i_queue_alert && i_config.queue_irq_enable);
    end
  end

  assign o_fault_rec   = fault_rec_r;
  assign o_fault_unrec = fault_unrec_r;
  assign o_irq         = irq_r;

`ifndef SYNTHESIS
  boot_expired_holds_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_boot_watchdog_expired |=> o_boot_watchdog_expired);

  boot_event_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   boot_event_r |-> o_boot_watchdog_expired && !$past(
      o_boot_watchdog_expired
  ));

  set_wins_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) events != '0 |=> (o_fault_status & $past(
      events
  )) == $past(
      events
  ));

  parity_unrecoverable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_fault_status[FAULT_PARITY] |=> o_fault_unrec);

  inject_lines_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_status[0] |=> o_fault_rec);

  inject_unrec_line_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_inject_status[1] |=> o_fault_unrec);

  one_start_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(i_start_valid));
`endif

endmodule
