module mbst_formal_jtag_tap_tb
  import mbst_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h14D4_2001,
    parameter int SCANS = 40000
);

  localparam int HALF = 5;
  localparam logic [4:0] CODES[5] = '{5'b00001, 5'b01000, 5'b01001, 5'b11111, 5'b10110};

  logic               tck;
  logic               trst_n;
  logic               tms;
  logic               tdi;
  logic               sticky_busy;
  logic               outstanding;
  dbg_status_e        capture_status;
  logic        [31:0] capture_data;
  logic               ack;
  dbg_answer_t        answer;
  logic               answer_reset;

  mbst_formal_jtag_tap #(
      .IDCODE(IDCODE)
  ) u_harness (
      .i_tck           (tck),
      .i_trst_n        (trst_n),
      .i_tms           (tms),
      .i_tdi           (tdi),
      .i_sticky_busy   (sticky_busy),
      .i_outstanding   (outstanding),
      .i_capture_status(capture_status),
      .i_capture_data  (capture_data),
      .i_ack           (ack),
      .i_answer        (answer),
      .i_answer_reset  (answer_reset)
  );

  // TCK now and then stops at either level
  initial begin
    tck = 1'b0;
    forever begin
      #(HALF) tck = ~tck;
      if ($urandom_range(499) == 0) begin
        repeat ($urandom_range(40 * HALF, 2 * HALF)) #1;
      end
    end
  end

  // TRST
  // It is held over a few edges at power-on, then pulsed now and then,
  // always between TCK edges. The power-on assertion is a falling edge after
  // time 0, because a flop starting at 0 sees no edge in a low TRST.
  initial begin
    trst_n = 1'b1;
    #(1);
    trst_n = 1'b0;
    repeat (3) @(posedge tck);
    #(2);
    trst_n = 1'b1;
    forever begin
      repeat ($urandom_range(20000 * HALF, 500 * HALF)) #1;
      @(posedge tck);
      #(2);
      trst_n = 1'b0;
      repeat ($urandom_range(8 * HALF, 1)) #1;
      @(negedge tck);
      #(2);
      trst_n = 1'b1;
    end
  end

  // bridge status, inside the rule the bridge keeps, and a free core side
  always @(negedge tck) begin
    logic        busy;
    dbg_status_e status;

    busy   = $urandom_range(7) == 0;
    status = busy ? DBG_STATUS_BUSY : dbg_status_e'($urandom_range(7));
    sticky_busy    <= busy;
    outstanding    <= 1'($urandom_range(1));
    capture_status <= status;
    capture_data   <= status == DBG_STATUS_DONE ? $urandom() : '0;
    ack            <= 1'($urandom_range(1));
    answer         <= '{status: dbg_status_e'($urandom_range(5)), data: $urandom()};
    answer_reset   <= $urandom_range(7) == 0;
  end

  // debugger
  // TMS and TDI change at the falling edge. It scans instructions and data
  // registers of lengths around each register's own, with pauses, and now
  // and then clocks TMS at random or leaves by five TMS-high edges.
  task automatic clock(input logic tms_value, input logic tdi_value);
    @(negedge tck);
    tms <= tms_value;
    tdi <= tdi_value;
  endtask

  task automatic shift(input int bits, input logic [63:0] data);
    for (int bit_index = 0; bit_index < bits; bit_index++) begin
      if (bit_index != bits - 1 && $urandom_range(29) == 0) begin
        // through Pause-DR and back
        clock(1'b1, data[bit_index%64]);
        clock(1'b0, 1'b0);
        repeat ($urandom_range(3)) clock(1'b0, 1'b0);
        clock(1'b1, 1'b0);
        clock(1'b0, 1'b0);
      end else begin
        clock(bit_index == bits - 1, data[bit_index%64]);
      end
    end
  endtask

  task automatic finish_scan();
    if ($urandom_range(5) == 0) begin
      clock(1'b0, 1'b0);
      repeat ($urandom_range(2)) clock(1'b0, 1'b0);
      clock(1'b1, 1'b0);
    end
    clock(1'b1, 1'b0);
    clock(1'b0, 1'b0);
  endtask

  task automatic scan_ir(input logic [4:0] code);
    clock(1'b1, 1'b0);
    clock(1'b1, 1'b0);
    clock(1'b0, 1'b0);
    clock(1'b0, 1'b0);
    shift(5, 64'(code));
    finish_scan();
  endtask

  task automatic scan_dr(input int bits, input logic [63:0] data);
    clock(1'b1, 1'b0);
    clock(1'b0, 1'b0);
    if (bits == 0) begin
      clock(1'b1, 1'b0);
    end else begin
      clock(1'b0, 1'b0);
      shift(bits, data);
    end
    finish_scan();
  endtask

  int scans;

  initial begin
    tms   = 1'b1;
    tdi   = 1'b0;
    scans = 0;
    wait (trst_n);
    clock(1'b0, 1'b0);
    forever begin
      int choice;
      int length_kind;
      int bits;
      logic [63:0] data;

      choice = $urandom_range(19);
      data = {$urandom(), $urandom()};
      length_kind = $urandom_range(4);
      if (choice < 5) begin
        scan_ir($urandom_range(3) == 0 ? 5'($urandom()) : CODES[$urandom_range(3)]);
      end else if (choice < 17) begin
        case (length_kind)
          0: bits = $urandom_range(2);
          1: bits = $urandom_range(33, 31);
          2: bits = $urandom_range(47, 45);
          3: bits = 46;
          default: bits = $urandom_range(60);
        endcase
        scan_dr(bits, data);
      end else if (choice < 19) begin
        repeat ($urandom_range(12, 1)) clock(1'($urandom_range(1)), 1'($urandom_range(1)));
        repeat ($urandom_range(7, 5)) clock(1'b1, 1'b0);
        clock(1'b0, 1'b0);
      end else begin
        repeat ($urandom_range(40, 1)) clock(1'($urandom_range(1)), 1'($urandom_range(1)));
        repeat (5) clock(1'b1, 1'b0);
        clock(1'b0, 1'b0);
      end
      @(posedge tck);
      #(1);
      if (u_harness.state_r != TAP_IDLE) begin
        repeat (5) clock(1'b1, 1'b0);
        clock(1'b0, 1'b0);
      end
      scans = scans + 1;
    end
  end

  // case counts and the end of the run
  int states[16];
  int shifted[5];
  int full_updates;
  int busy_clears;
  int done_captures;
  int trst_in_shift;
  int five_resets;
  tap_state_e state_seen_r;

  initial begin
    states        = '{default: 0};
    shifted       = '{default: 0};
    full_updates  = 0;
    busy_clears   = 0;
    done_captures = 0;
    trst_in_shift = 0;
    five_resets   = 0;
  end

  always @(posedge tck) begin
    states[int'(u_harness.state_r)] <= states[int'(u_harness.state_r)] + 1;
    if (u_harness.state_r == TAP_SHIFT_DR) begin
      for (int code = 0; code < 5; code++) begin
        if (u_harness.instruction_r == CODES[code]) begin
          shifted[code] <= shifted[code] + 1;
        end
      end
    end
    if (u_harness.update_ref && u_harness.shifts_r == 6'd46) begin
      full_updates <= full_updates + 1;
    end
    if (u_harness.busy_clear_ref) begin
      busy_clears <= busy_clears + 1;
    end
    if (u_harness.capture_ref && capture_status == DBG_STATUS_DONE && capture_data != 0) begin
      done_captures <= done_captures + 1;
    end
    if (tms && u_harness.tms_high_r == 3'd4 && u_harness.run_start_r inside {TAP_SHIFT_DR,
        TAP_PAUSE_DR, TAP_SHIFT_IR, TAP_PAUSE_IR}) begin
      five_resets <= five_resets + 1;
    end
    state_seen_r <= u_harness.state_r;
    if (scans == SCANS) begin
      $display("tap: %0d scans, %0d full DBG_ACCESS updates, %0d busy clears, %0d done captures",
               scans, full_updates, busy_clears, done_captures);
      $display("tap: %0d TRST pulses in a shift, %0d resets by five TMS-high edges", trst_in_shift,
               five_resets);
      for (int state = 0; state < 16; state++) begin
        if (states[state] == 0) begin
          $fatal(1, "tap: state %0d never reached", state);
        end
      end
      for (int code = 0; code < 5; code++) begin
        if (shifted[code] == 0) begin
          $fatal(1, "tap: no data register shift with instruction %b", CODES[code]);
        end
      end
      if (full_updates == 0 || busy_clears == 0 || done_captures == 0 || trst_in_shift == 0 ||
          five_resets == 0) begin
        $fatal(1, "tap: stimulus missed a case");
      end
      $finish;
    end
  end

  always @(negedge trst_n) begin
    if (state_seen_r == TAP_SHIFT_DR || state_seen_r == TAP_SHIFT_IR) begin
      trst_in_shift <= trst_in_shift + 1;
    end
  end

endmodule
