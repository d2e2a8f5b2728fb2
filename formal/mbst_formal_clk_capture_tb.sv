module mbst_formal_clk_capture_tb #(
    parameter int TIMEOUT_CYCLES = 6,
    parameter bit DONE_BEHAVES = 1'b0,
    parameter int DONE_DELAY = 3,
    parameter bit CHECK_TIMEOUT = 1'b1,
    parameter int CYCLES = 500000
);

  logic clk;
  logic rst_n;
  logic capture_req;
  logic [mbst_pkg::PULSE_MASK_W-1:0] capture_mask;
  logic capture_los;
  logic cap_done;

  mbst_formal_clk_capture #(
      .TIMEOUT_CYCLES(TIMEOUT_CYCLES),
      .DONE_BEHAVES  (DONE_BEHAVES),
      .DONE_DELAY    (DONE_DELAY),
      .CHECK_TIMEOUT (CHECK_TIMEOUT)
  ) u_harness (
      .i_clk         (clk),
      .i_rst_n       (rst_n),
      .i_capture_req (capture_req),
      .i_capture_mask(capture_mask),
      .i_capture_los (capture_los),
      .i_cap_done    (cap_done)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // stimulus
  // The lbist side raises a request at random, with a random mask and launch
  // mode, holds it until the acknowledge or a stuck channel, and drops it after. The partition side either toggles
  // done at random or answers the request within DONE_DELAY cycles. A stuck
  // channel is revived by a reset.
  logic counting;
  int   acks;
  int   stucks;
  int   launches;
  int   lag;
  int   response;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    capture_req = 1'b0;
    capture_mask = 4'b0001;
    capture_los = 1'b0;
    cap_done = 1'b0;
    lag = 0;
    response = 1;
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      @(posedge clk);
      rst_n <= !(u_harness.capture_stuck && $urandom_range(15) == 0);

      if (u_harness.capture_ack || u_harness.capture_stuck || !rst_n) begin
        capture_req <= 1'b0;
      end else if (!capture_req && $urandom_range(3) == 0) begin
        capture_req  <= 1'b1;
        capture_mask <= 4'($urandom_range(15, 1));
        capture_los  <= 1'($urandom_range(1));
      end

      if (!DONE_BEHAVES) begin
        if ($urandom_range(2) == 0) begin
          cap_done <= 1'($urandom_range(1));
        end
      end else if (!rst_n) begin
        cap_done <= 1'b0;
      end else if (cap_done != u_harness.cap_req) begin
        lag = lag + 1;
        if (lag >= response) begin
          cap_done <= u_harness.cap_req;
          lag = 0;
          response = $urandom_range(DONE_DELAY, 1);
        end
      end else begin
        lag = 0;
      end
    end
    $display("capture: %0d acknowledges, %0d stuck channels, %0d launch samples", acks, stucks,
             launches);
    if (acks == 0 || launches == 0 || (!DONE_BEHAVES && stucks == 0)) begin
      $fatal(1, "capture: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      acks     <= 0;
      stucks   <= 0;
      launches <= 0;
    end else begin
      acks     <= acks + int'(u_harness.capture_ack);
      stucks   <= stucks + int'(u_harness.stuck_event);
      launches <= launches + int'(u_harness.launch_sample && rst_n);
    end
  end

endmodule
