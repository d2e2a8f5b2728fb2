module mbst_formal_part_channel_tb #(
    parameter bit ONLINE_EN = 1'b1,
    parameter int CYCLES = 400000
);

  logic        clk;
  logic        rst_n;
  logic [15:0] quiesce_debounce;
  logic [15:0] quiesce_timeout;
  logic        session_online;
  logic        window_request;
  logic        close;
  logic        release_all;
  logic        busy_want;
  logic        partition_busy;
  logic        capture_stuck;
  logic        quiesce_ack;

  mbst_formal_part_channel #(
      .ONLINE_EN(ONLINE_EN)
  ) u_harness (
      .i_clk             (clk),
      .i_rst_n           (rst_n),
      .i_quiesce_debounce(quiesce_debounce),
      .i_quiesce_timeout (quiesce_timeout),
      .i_session_online  (session_online),
      .i_window_request  (window_request),
      .i_close           (close),
      .i_release         (release_all),
      .i_partition_busy  (partition_busy),
      .i_capture_stuck   (capture_stuck),
      .i_quiesce_ack     (quiesce_ack)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // A test starts only on a window that was open in the cycle before.
  assign partition_busy = busy_want && (u_harness.busy_r || u_harness.open_r);

  // stimulus
  // Sessions follow the scheduler and partition unit loosely: window requests,
  // tests that run and finish, a close level held for a while, a release
  // pulse while the close level holds a closed channel, and an acknowledge that drops now and
  // then. The close comes at random times, also while a window opens.
  logic counting;
  int   windows;
  int   busy_closes;
  int   releases;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    quiesce_debounce = 16'd2;
    quiesce_timeout = 16'd1;
    session_online = 1'b0;
    window_request = 1'b0;
    close = 1'b0;
    release_all = 1'b0;
    busy_want = 1'b0;
    capture_stuck = 1'b0;
    quiesce_ack = 1'b0;
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n            <= $urandom_range(1999) != 0;
      quiesce_debounce <= 16'($urandom_range(4));
      window_request   <= $urandom_range(7) == 0;
      close            <= close ? $urandom_range(7) != 0 : $urandom_range(49) == 0;
      release_all      <= 1'b0;
      if (close && u_harness.closed && $urandom_range(19) == 0) begin
        close       <= 1'b1;
        release_all <= 1'b1;
      end
      capture_stuck <= $urandom_range(299) == 0;
      // on-line sessions come only after the off-line session was released
      if (!rst_n || !u_harness.released_r) begin
        session_online <= 1'b0;
      end else if ($urandom_range(99) == 0) begin
        session_online <= 1'($urandom_range(1));
      end
      if ($urandom_range(9) == 0) begin
        busy_want <= 1'($urandom_range(1));
      end
      if ($urandom_range(3) == 0) begin
        quiesce_ack <= $urandom_range(15) != 0;
      end
    end
    $display("partition channel: %0d windows, %0d closes held by a busy partition, %0d releases",
             windows, busy_closes, releases);
    if (windows == 0 || busy_closes == 0 || releases == 0) begin
      $fatal(1, "partition channel: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      windows     <= 0;
      busy_closes <= 0;
      releases    <= 0;
    end else if (rst_n) begin
      windows <= windows + int'(u_harness.window_open && !u_harness.open_r);
      busy_closes <= busy_closes + int'(u_harness.span_r && !u_harness.window_open &&
                                        !u_harness.part_rst_req && partition_busy);
      releases <= releases + int'(release_all && !u_harness.released_r);
    end
  end

endmodule
