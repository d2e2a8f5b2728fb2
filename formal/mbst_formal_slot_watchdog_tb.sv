module mbst_formal_slot_watchdog_tb
  import mbst_pkg::*;
#(
    parameter int CYCLES = 2000000
);

  logic              clk;
  logic              rst_n;
  logic              start;
  logic [WDOG_W-1:0] bound;
  logic              pause;
  logic              done;

  mbst_formal_slot_watchdog u_harness (
      .i_clk  (clk),
      .i_rst_n(rst_n),
      .i_start(start),
      .i_bound(bound),
      .i_pause(pause),
      .i_done (done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus
  // Bounds of one to three units keep expiries frequent. The done pulses come
  // rarely and are sometimes placed right at the bound to hit the race.
  // Pauses come in bursts, as a dump holds a sequencer, and also land on the
  // cycle that would otherwise decide the expiry.
  logic counting;
  logic pausing;
  int   expiries;
  int   stopped;
  int   late_done;
  int   paused_at_bound;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    start = 1'b0;
    bound = '0;
    pause = 1'b0;
    pausing = 1'b0;
    done = 1'b0;
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n <= $urandom_range(99999) != 0;
      done  <= 1'b0;
      start <= 1'b0;
      if ($urandom_range(299) == 0) begin
        pausing <= !pausing;
      end
      pause <= (pausing && $urandom_range(
          3
      ) != 0) ||
          (u_harness.live_r && u_harness.elapsed_r + 27'd2 == u_harness.limit_r && $urandom_range(
          7
      ) == 0);
      if ($urandom_range(1999) == 0) begin
        start <= 1'b1;
        bound <= WDOG_W'($urandom_range(3, 1));
      end else if (u_harness.live_r &&
                   u_harness.elapsed_r + 27'd2 >= u_harness.limit_r &&
                   $urandom_range(
              3
          ) == 0) begin
        done <= 1'b1;
      end else if ($urandom_range(4999) == 0) begin
        done <= 1'b1;
      end
    end
    $display("watchdog: %0d expiries, %0d runs stopped by done, %0d done pulses at the bound",
             expiries, stopped, late_done);
    $display("watchdog: %0d pauses at the bound", paused_at_bound);
    if (expiries == 0 || stopped == 0 || late_done == 0 || paused_at_bound == 0) begin
      $fatal(1, "watchdog: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      expiries <= 0;
      stopped <= 0;
      late_done <= 0;
      paused_at_bound <= 0;
    end else if (rst_n) begin
      paused_at_bound <= paused_at_bound +
          int'(pause && u_harness.live_r && u_harness.elapsed_r + 27'd1 == u_harness.limit_r);
      expiries <= expiries + int'(u_harness.expired);
      stopped <= stopped + int'(done && u_harness.live_r);
      late_done <= late_done +
          int'(done && u_harness.live_r && u_harness.elapsed_r + 27'd2 >= u_harness.limit_r);
    end
  end

endmodule
