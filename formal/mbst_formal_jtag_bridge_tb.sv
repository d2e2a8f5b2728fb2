module mbst_formal_jtag_bridge_tb
  import mbst_pkg::*;
#(
    parameter int RATIO = 8,
    parameter int HOLDOFF_CYCLES = 24,
    parameter bit CHECK_TRST = 1'b1,
    parameter int CYCLES = 2000000
);

  localparam int CORE_HALF = 5;

  logic                             clk;
  logic                             tck;
  logic                             trst_n;
  logic                             rst_n;
  logic                             dbg_en;
  logic                             tap_reset;
  logic                             update;
  logic                             capture;
  logic                             busy_clear;
  logic          [DBG_ACCESS_W-1:0] access_value;
  logic                             ready_late;
  dbg_response_t                    response;

  mbst_formal_jtag_bridge #(
      .RATIO         (RATIO),
      .HOLDOFF_CYCLES(HOLDOFF_CYCLES),
      .CHECK_TRST    (CHECK_TRST)
  ) u_harness (
      .i_clk         (clk),
      .i_tck         (tck),
      .i_trst_n      (trst_n),
      .i_rst_n       (rst_n),
      .i_dbg_en      (dbg_en),
      .i_tap_reset   (tap_reset),
      .i_update      (update),
      .i_capture     (capture),
      .i_busy_clear  (busy_clear),
      .i_access_value(access_value),
      .i_ready_late  (ready_late),
      .i_response    (response)
  );

  // clocks
  // TCK has random high and low times of at least half the RATIO core
  // periods, and now and then stops at either level.
  initial begin
    clk = 1'b0;
    forever #(CORE_HALF) clk = ~clk;
  end

  initial begin
    tck = 1'b0;
    #(4 * CORE_HALF);
    forever begin
      repeat ($urandom_range(4 * RATIO * CORE_HALF, RATIO * CORE_HALF)) #1;
      tck = ~tck;
      if ($urandom_range(199) == 0) begin
        repeat ($urandom_range(400 * CORE_HALF, 20 * CORE_HALF)) #1;
      end
    end
  end

  // resets
  // TRST falls and rises at any time. At power-on it is held over a few TCK
  // edges, and without CHECK_TRST the core reset is held as long.
  logic counting;
  int   core_cycle;

  initial begin
    counting = 1'b0;
    #(3 * CORE_HALF);
    counting = 1'b1;
  end

  initial begin
    trst_n = 1'b0;
    repeat (3) @(posedge tck);
    #(CORE_HALF);
    trst_n = 1'b1;
    forever begin
      repeat ($urandom_range(4000 * RATIO * CORE_HALF, 100 * RATIO * CORE_HALF)) #1;
      trst_n = 1'b0;
      repeat ($urandom_range(20 * RATIO * CORE_HALF, 1)) #1;
      trst_n = 1'b1;
    end
  end

  int reset_left;

  initial begin
    rst_n  = 1'b0;
    dbg_en = 1'b1;
  end

  always @(negedge clk) begin
    if (!counting || core_cycle < 4 || (!CHECK_TRST && !u_harness.trst_clocked_r)) begin
      rst_n      <= 1'b0;
      reset_left <= 0;
    end else if (reset_left > 0) begin
      reset_left <= reset_left - 1;
      rst_n      <= reset_left == 1;
    end else if ($urandom_range(2999) == 0) begin
      rst_n      <= 1'b0;
      reset_left <= $urandom_range(4 * HOLDOFF_CYCLES, 1);
    end
  end

  // debugger
  // It mostly scans DBG_ACCESS: a capture, then an update with a read or a
  // write a few edges later. Now and then it captures early, clears sticky
  // busy or passes through Test-Logic-Reset.
  always_ff @(negedge tck) begin
    tap_reset    <= $urandom_range(99) == 0 || (tap_reset && $urandom_range(3) != 0);
    capture      <= $urandom_range(5) == 0;
    update       <= $urandom_range(2) == 0;
    busy_clear   <= $urandom_range(9) == 0;
    access_value <= DBG_ACCESS_W'({$urandom(), $urandom()});
    if ($urandom_range(9) != 0) begin
      access_value[DBG_OP_LSB+:2] <= 2'($urandom_range(2, 1));
    end
  end

  // register block and enable
  always @(negedge clk) begin
    ready_late <= 1'($urandom_range(1));
    response   <= '{error: $urandom_range(3) == 0, data: $urandom()};
    if (dbg_en ? $urandom_range(1999) == 0 : $urandom_range(199) == 0) begin
      dbg_en <= !dbg_en;
    end
  end

  // case counts and the end of the run
  int answers[6];
  int tck_resets;
  int core_resets;
  int access_resets;

  always_ff @(posedge clk) begin
    if (!counting) begin
      core_cycle  <= 0;
      core_resets <= 0;
    end else begin
      core_cycle <= core_cycle + 1;
      if (!rst_n && !u_harness.core_in_reset_r && u_harness.live_r) begin
        core_resets <= core_resets + 1;
      end
    end
    if (core_cycle == CYCLES) begin
      $display("bridge: answers none %0d, done %0d, error %0d, busy %0d, disabled %0d, reset %0d",
               answers[0], answers[1], answers[2], answers[3], answers[4], answers[5]);
      $display("bridge: %0d tck and %0d core resets of a live request, %0d tck resets in an access",
               tck_resets, core_resets, access_resets);
      if (answers[int'(DBG_STATUS_DONE)] == 0 || answers[int'(DBG_STATUS_ERROR)] == 0 ||
          answers[int'(DBG_STATUS_DISABLED)] == 0 || answers[int'(DBG_STATUS_RESET)] == 0 ||
          tck_resets == 0 || core_resets == 0 || access_resets == 0) begin
        $fatal(1, "bridge: stimulus missed a case");
      end
      $finish;
    end
  end

  initial begin
    answers       = '{default: 0};
    tck_resets    = 0;
    access_resets = 0;
  end

  always @(posedge tck) begin
    if (u_harness.taken && u_harness.tck_checking) begin
      answers[int'(u_harness.answer_sampled_r.status)] <=
          answers[int'(u_harness.answer_sampled_r.status)] + 1;
    end
    if (!u_harness.u_tck.control_rst_n && u_harness.request) begin
      tck_resets <= tck_resets + 1;
      if (u_harness.dbg_valid || u_harness.ack) begin
        access_resets <= access_resets + 1;
      end
    end
  end

endmodule
