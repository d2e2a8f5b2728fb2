module mbst_formal_part_tb
  import mbst_pkg::*;
#(
    parameter int PARTITIONS = 2,
    parameter bit ONLINE_EN = 1'b1,
    parameter int GLOBAL_RESET_CYCLES = 4,
    parameter int CYCLES = 400000
);

  logic                     clk;
  logic                     rst_n;
  config_t                  part_config;
  logic                     session_online;
  logic    [PARTITIONS-1:0] window_request;
  logic    [PARTITIONS-1:0] partition_busy;
  logic    [PARTITIONS-1:0] capture_stuck;
  logic                     session_end;
  logic    [PARTITIONS-1:0] partition_failed;
  logic    [PARTITIONS-1:0] partition_tested;
  logic    [PARTITIONS-1:0] quiesce_ack;

  mbst_formal_part #(
      .PARTITIONS         (PARTITIONS),
      .ONLINE_EN          (ONLINE_EN),
      .GLOBAL_RESET_CYCLES(GLOBAL_RESET_CYCLES)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_config          (part_config),
      .i_session_online  (session_online),
      .i_window_request  (window_request),
      .i_partition_busy  (partition_busy),
      .i_capture_stuck   (capture_stuck),
      .i_session_end     (session_end),
      .i_partition_failed(partition_failed),
      .i_partition_tested(partition_tested),
      .i_quiesce_ack     (quiesce_ack)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus
  // Each reset runs the off-line session and then on-line sessions until the
  // next reset. Windows are requested at random, tests run for a few cycles
  // in open windows, and the session ends after a random time. A partition
  // answers its quiesce request after a delay, with an acknowledge that
  // sometimes drops for a cycle before the window opens or while it is open.
  // The quiesce settings change only at reset, as in the proof.
  logic counting;
  int   session_length;
  int   busy_count     [PARTITIONS];
  int   answer_delay   [PARTITIONS];
  int   online_windows;
  int   online_exits;
  int   unclamps;
  int   releases;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    part_config = '0;
    session_online = 1'b0;
    window_request = '0;
    partition_busy = '0;
    capture_stuck = '0;
    session_end = 1'b0;
    partition_failed = '0;
    partition_tested = '0;
    quiesce_ack = '0;
    session_length = 0;
    for (int p = 0; p < PARTITIONS; p++) begin
      busy_count[p]   = 0;
      answer_delay[p] = 0;
    end
    repeat (4) @(posedge clk);
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);

      // reset with new settings
      if ($urandom_range(19999) == 0 || cycle == 0) begin
        rst_n <= 1'b0;
        part_config.quiesce_debounce <= 16'($urandom_range(6));
        part_config.quiesce_timeout <= 16'($urandom_range(2));
        part_config.reset_policy <= $urandom_range(1) != 0 ? '1 : '0;
        session_online <= 1'b0;
        window_request <= '0;
        partition_busy <= '0;
        capture_stuck <= '0;
        session_end <= 1'b0;
        session_length = $urandom_range(200, 20);
        for (int p = 0; p < PARTITIONS; p++) begin
          busy_count[p] = 0;
        end
        continue;
      end
      rst_n <= 1'b1;

      // session end and the next session after the hand-off
      session_end <= 1'b0;
      if (u_harness.release_done && rst_n) begin
        session_online <= ONLINE_EN;
        session_length = $urandom_range(300, 20);
      end else if (session_length > 0) begin
        session_length--;
        if (session_length == 0) begin
          session_end    <= 1'b1;
          window_request <= '0;
        end
      end

      for (int p = 0; p < PARTITIONS; p++) begin
        // windows and tests
        if (session_length > 1 && $urandom_range(29) == 0) begin
          window_request[p] <= 1'b1;
        end
        if (u_harness.window_open[p] && busy_count[p] == 0 && !partition_busy[p] && $urandom_range(
                3
            ) == 0) begin
          busy_count[p] = $urandom_range(12, 1);
        end
        if (busy_count[p] > 0) begin
          busy_count[p]--;
        end
        partition_busy[p] <= busy_count[p] > 0;
        partition_tested[p] <= partition_tested[p] || partition_busy[p];
        partition_failed[p] <= 1'($urandom_range(1));
        capture_stuck[p] <= capture_stuck[p] || (partition_busy[p] && $urandom_range(999) == 0);

        // quiesce answer
        if (!u_harness.quiesce_req[p]) begin
          quiesce_ack[p] <= 1'b0;
          answer_delay[p] = $urandom_range(8);
        end else if (answer_delay[p] > 0) begin
          answer_delay[p]--;
        end else begin
          quiesce_ack[p] <= $urandom_range(39) != 0;
        end
      end
    end
    $display("partitions: %0d on-line windows, %0d exits, %0d unclamps, %0d hand-offs",
             online_windows, online_exits, unclamps, releases);
    if (releases == 0 || unclamps == 0 ||
        (ONLINE_EN && (online_windows == 0 || online_exits == 0))) begin
      $fatal(1, "partitions: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  logic [PARTITIONS-1:0] was_open_r;

  always_ff @(posedge clk) begin
    if (!counting || !rst_n) begin
      was_open_r <= '0;
    end else begin
      was_open_r <= (was_open_r | u_harness.online_open) & u_harness.quiesce_req;
    end
  end

  always_ff @(posedge clk) begin
    if (!counting) begin
      online_windows <= 0;
      online_exits   <= 0;
      unclamps       <= 0;
      releases       <= 0;
    end else if (rst_n) begin
      online_windows <= online_windows + $countones(u_harness.online_open & ~was_open_r);
      online_exits <= online_exits + $countones(
          was_open_r & u_harness.quiesce_req_r & ~u_harness.quiesce_req
      );
      unclamps <= unclamps + $countones(u_harness.clamp_r & ~u_harness.clamp);
      releases <= releases + int'(u_harness.release_done);
    end
  end

endmodule
