module mbst_formal_sched_tb
  import mbst_pkg::*;
#(
    parameter int CYCLES = 200000
);

  logic                              clk;
  logic                              rst_n;
  config_t                           sched_config;
  online_cmd_t                       online_cmd;
  logic                              sched_write;
  logic         [       ENTRY_W-1:0] sched_write_index;
  test_desc_t                        sched_write_desc;
  boot_status_t                      boot_status;
  logic                              repair_ready;
  logic         [     NUM_SLOTS-1:0] done_valid;
  slot_done_t   [     NUM_SLOTS-1:0] done;
  logic         [     NUM_SLOTS-1:0] watchdog_expired;
  logic                              lock_lost;
  logic                              lock_timeout;
  logic                              clksel_timeout;
  logic         [NUM_PARTITIONS-1:0] quiesce_lost;
  logic         [NUM_PARTITIONS-1:0] quiesce_timeout;
  logic         [NUM_PARTITIONS-1:0] capture_stuck;
  logic         [NUM_PARTITIONS-1:0] window_open;
  logic                              release_done;
  logic                              pop;
  logic         [    RQ_LEVEL_W-1:0] initial_level;
  logic         [NUM_PARTITIONS-1:0] dump_pending;
  dump_result_t [NUM_PARTITIONS-1:0] dump_result;
  logic                              dump_end_clear;

  mbst_formal_sched u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_config           (sched_config),
      .i_online_cmd       (online_cmd),
      .i_sched_write      (sched_write),
      .i_sched_write_index(sched_write_index),
      .i_sched_write_desc (sched_write_desc),
      .i_boot_status      (boot_status),
      .i_repair_ready     (repair_ready),
      .i_done_valid       (done_valid),
      .i_done             (done),
      .i_watchdog_expired (watchdog_expired),
      .i_lock_lost        (lock_lost),
      .i_lock_timeout     (lock_timeout),
      .i_clksel_timeout   (clksel_timeout),
      .i_quiesce_lost     (quiesce_lost),
      .i_quiesce_timeout  (quiesce_timeout),
      .i_capture_stuck    (capture_stuck),
      .i_window_open      (window_open),
      .i_release_done     (release_done),
      .i_pop              (pop),
      .i_initial_level    (initial_level),
      .i_dump_pending     (dump_pending),
      .i_dump_result      (dump_result),
      .i_dump_end_clear   (dump_end_clear)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic test_desc_t random_desc();
    test_desc_t desc;
    desc = test_desc_t'({$urandom(), $urandom(), $urandom(), $urandom(), $urandom(), $urandom()});
    desc.common.kind = $urandom_range(5) == 0 ? test_kind_e'($urandom_range(3, 2)) :
        test_kind_e'($urandom_range(1));
    desc.common.target = PART_W'($urandom_range(3));
    desc.common.offline = $urandom_range(4) != 0;
    desc.common.online = 1'($urandom_range(1));
    desc.common.retry = 1'($urandom_range(1));
    desc.common.weight = WEIGHT_W'($urandom_range(40));
    desc.fields.lbist.at_speed = 1'($urandom_range(1));
    return desc;
  endfunction

  // stimulus
  // Each run resets the scheduler, loads a short schedule, and plays the
  // slots, partitions, clock unit and firmware at random: runs end after a
  // random time with a random status, aborts end a run soon, windows open a
  // few cycles after their request, and the queue is drained at a random
  // rate, sometimes not at all. Now and then an LBIST run ends with a stuck
  // capture channel, which stays stuck until the next reset. Some LBIST runs
  // dump, and their completions wait a random time for the dump to end, and
  // the dump unit holds off a session end now and then.
  logic counting;
  int   session_count;
  int   start_count;
  int   retry_count;
  int   two_run_count;
  int   skip_count;
  int   stuck_skip_count;
  int   pop_rate;
  int   entries;
  int   countdown        [     NUM_SLOTS];
  logic aborted          [     NUM_SLOTS];
  int   window_delay     [NUM_PARTITIONS];
  int   release_delay;
  int   dump_tail        [NUM_PARTITIONS];
  int   dump_wait_count;
  int   end_wait_count;
  int   arm_count;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    sched_config = '0;
    online_cmd = '0;
    sched_write = 1'b0;
    sched_write_index = '0;
    sched_write_desc = '0;
    boot_status = '0;
    repair_ready = 1'b0;
    done_valid = '0;
    done = '0;
    watchdog_expired = '0;
    lock_lost = 1'b0;
    lock_timeout = 1'b0;
    clksel_timeout = 1'b0;
    quiesce_lost = '0;
    quiesce_timeout = '0;
    capture_stuck = '0;
    window_open = '0;
    release_done = 1'b0;
    pop = 1'b0;
    initial_level = '0;
    dump_pending = '0;
    dump_result = '0;
    dump_end_clear = 1'b1;
    pop_rate = 0;
    release_delay = 0;
    for (int slot = 0; slot < NUM_SLOTS; slot++) begin
      countdown[slot] = 0;
      aborted[slot]   = 1'b0;
    end
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      window_delay[partition] = 0;
    end
    repeat (2) @(posedge clk);
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // new run
      if (cycle % 4000 == 0) begin
        rst_n <= 1'b0;
        initial_level <= RQ_LEVEL_W'($urandom_range(RQ_DEPTH));
        sched_config.budget <= BUDGET_W'($urandom_range(120, 30));
        boot_status <= '0;
        repair_ready <= 1'b0;
        done_valid <= '0;
        dump_pending <= '0;
        capture_stuck <= '0;
        window_open <= '0;
        pop_rate = $urandom_range(3) == 0 ? 0 : $urandom_range(60);
        entries  = $urandom_range(40, 4);
        for (int slot = 0; slot < NUM_SLOTS; slot++) begin
          countdown[slot] = 0;
        end
        continue;
      end
      rst_n <= 1'b1;

      // schedule load, one entry a cycle, then the boot status
      sched_write <= 1'b0;
      if (cycle % 4000 > 2 && cycle % 4000 < entries + 3) begin
        sched_write       <= 1'b1;
        sched_write_index <= ENTRY_W'(cycle % 4000 - 3);
        sched_write_desc  <= random_desc();
      end else if (cycle % 4000 == entries + 4) begin
        boot_status.done    <= 1'b1;
        boot_status.valid   <= 1'b1;
        boot_status.entries <= (ENTRY_W + 1)'(entries);
        repair_ready        <= 1'b1;
      end

      // slot runs
      for (int slot = 0; slot < NUM_SLOTS; slot++) begin
        if (u_harness.start_valid[slot]) begin
          countdown[slot] = $urandom_range(60, 2);
          aborted[slot]   = 1'b0;
        end else if (u_harness.abort[slot] && countdown[slot] > 0) begin
          countdown[slot] = countdown[slot] > 3 ? 3 : countdown[slot];
          aborted[slot]   = 1'b1;
        end
        if (done_valid[slot] && u_harness.done_ready[slot]) begin
          done_valid[slot] <= 1'b0;
        end else if (u_harness.running_r[slot] && !done_valid[slot] && countdown[slot] > 0) begin
          countdown[slot]--;
          if (countdown[slot] == 0) begin
            done_valid[slot] <= 1'b1;
            done[slot] <= slot_done_t'({$urandom(), $urandom(), $urandom(), $urandom()});
            done[slot].status <= aborted[slot] ? DONE_ABORTED : done_status_e'($urandom_range(1));
            if (slot < SLOT_ENGINE_BASE && $urandom_range(15) == 0) begin
              capture_stuck[slot-SLOT_LBIST_BASE] <= 1'b1;
              done[slot].status <= DONE_FAIL;
              done[slot].cause <= CAUSE_CAPTURE_TIMEOUT;
              done[slot].detail <= '0;
            end
          end
        end
        watchdog_expired[slot] <= u_harness.running_r[slot] && !done_valid[slot] && $urandom_range(
            999
        ) == 0;
      end

      // dumps start with their run and end a while after its completion
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (u_harness.start_valid[SLOT_LBIST_BASE+partition]) begin
          dump_pending[partition] <= $urandom_range(2) == 0;
          dump_result[partition]  <= dump_result_t'($urandom());
          dump_tail[partition] = $urandom_range(30);
        end else if (dump_pending[partition] && done_valid[SLOT_LBIST_BASE+partition]) begin
          if (dump_tail[partition] == 0) begin
            dump_pending[partition] <= 1'b0;
          end else begin
            dump_tail[partition]--;
          end
        end
      end
      dump_end_clear  <= $urandom_range(3) != 0;

      // clock and partition events
      lock_lost       <= $urandom_range(1999) == 0;
      lock_timeout    <= $urandom_range(1999) == 0;
      clksel_timeout  <= $urandom_range(1999) == 0;
      quiesce_lost    <= '0;
      quiesce_timeout <= '0;
      if ($urandom_range(499) == 0) begin
        quiesce_lost[$urandom_range(3)] <= 1'b1;
      end
      if ($urandom_range(499) == 0) begin
        quiesce_timeout[$urandom_range(3)] <= 1'b1;
      end

      // windows open a few cycles after the request and close at the session end
      for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
        if (u_harness.session_end) begin
          window_open[partition] <= 1'b0;
        end else if (u_harness.window_request[partition] && !window_open[partition]) begin
          if (window_delay[partition] == 0) begin
            window_delay[partition] = $urandom_range(6, 1);
          end else begin
            window_delay[partition]--;
            window_open[partition] <= window_delay[partition] == 0;
          end
        end
      end

      // session hand-off and on-line requests
      release_done <= 1'b0;
      if (u_harness.session_end) begin
        release_delay = $urandom_range(8, 2);
      end else if (release_delay > 0) begin
        release_delay--;
        release_done <= release_delay == 0;
      end
      online_cmd <= '0;
      if (u_harness.session_state == SESSION_IDLE && $urandom_range(49) == 0) begin
        online_cmd.valid  <= 1'b1;
        online_cmd.target <= ONLINE_TARGET_W'($urandom_range(16));
      end

      // firmware drains the queue
      pop <= $urandom_range(99) < pop_rate;
    end
    $display(
        "scheduler: %0d sessions, %0d starts, %0d retry starts, %0d two-run records, %0d skips, %0d stuck skips",
        session_count, start_count, retry_count, two_run_count, skip_count, stuck_skip_count);
    $display("scheduler: %0d completions held by a dump, %0d end waits, %0d dump arms",
             dump_wait_count, end_wait_count, arm_count);
    if (session_count == 0 || start_count == 0 || retry_count == 0 || two_run_count == 0 ||
        skip_count == 0 || stuck_skip_count == 0 || dump_wait_count == 0 || end_wait_count == 0 ||
        arm_count == 0) begin
      $fatal(1, "scheduler: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      session_count <= 0;
      start_count   <= 0;
      retry_count   <= 0;
      two_run_count <= 0;
      skip_count    <= 0;
      stuck_skip_count <= 0;
      dump_wait_count <= 0;
      end_wait_count <= 0;
      arm_count <= 0;
    end else if (rst_n) begin
      dump_wait_count <= dump_wait_count +
          int'(|(dump_pending & done_valid[SLOT_LBIST_BASE+:NUM_PARTITIONS]));
      end_wait_count <= end_wait_count + int'(u_harness.dump_end_request && !dump_end_clear);
      arm_count <= arm_count + int'(u_harness.dump_arm_valid);
      session_count <= session_count + int'(u_harness.session_done);
      start_count <= start_count + int'(u_harness.first_start);
      retry_count <= retry_count + int'(u_harness.retry_start);
      two_run_count <= two_run_count +
          int'(u_harness.record_taken && u_harness.push_record.runs == 2'd2);
      skip_count <= skip_count + int'(u_harness.skip_record);
      stuck_skip_count <= stuck_skip_count +
          int'(u_harness.skip_record && record_cause(u_harness.push_record) == CAUSE_CAPTURE_STUCK);
    end
  end

endmodule
