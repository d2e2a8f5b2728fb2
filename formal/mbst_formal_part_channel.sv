module mbst_formal_part_channel #(
    parameter bit ONLINE_EN = 1'b1
) (
    input logic        i_clk,
    input logic        i_rst_n,
    input logic [15:0] i_quiesce_debounce,
    input logic [15:0] i_quiesce_timeout,
    input logic        i_session_online,
    input logic        i_window_request,
    input logic        i_close,
    input logic        i_release,
    input logic        i_partition_busy,
    input logic        i_capture_stuck,
    input logic        i_quiesce_ack
);

  logic window_open;
  logic closed;
  logic quiesce_req;
  logic clamp;
  logic part_rst_req;
  logic quiesce_lost;
  logic quiesce_timeout;

  mbst_part_channel #(
      .ONLINE_EN(ONLINE_EN)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_quiesce_debounce(i_quiesce_debounce),
      .i_quiesce_timeout (i_quiesce_timeout),
      .i_session_online  (i_session_online),
      .i_window_request  (i_window_request),
      .i_close           (i_close),
      .i_release         (i_release),
      .i_partition_busy  (i_partition_busy),
      .i_capture_stuck   (i_capture_stuck),
      .o_window_open     (window_open),
      .o_closed          (closed),
      .i_quiesce_ack     (i_quiesce_ack),
      .o_quiesce_req     (quiesce_req),
      .o_clamp           (clamp),
      .o_part_rst_req    (part_rst_req),
      .o_quiesce_lost    (quiesce_lost),
      .o_quiesce_timeout (quiesce_timeout)
  );

  // outputs the properties do not use
  logic unused_outputs;

  assign unused_outputs = ^{closed, quiesce_req, quiesce_lost, quiesce_timeout};

  // previous cycle
  logic checking_r;
  logic released_r;
  logic busy_r;
  logic open_r;
  logic clamp_r;
  logic rst_req_r;
  logic span_r;
  logic held_before_r;

  // The window span starts with the open window and ends when the partition
  // reset is asserted again. The cycle before the window opens, in which the
  // reset is already released behind the clamps, is checked one cycle late.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r    <= 1'b0;
      released_r    <= 1'b0;
      busy_r        <= 1'b0;
      open_r        <= 1'b0;
      clamp_r       <= 1'b0;
      rst_req_r     <= 1'b1;
      span_r        <= 1'b0;
      held_before_r <= 1'b0;
    end else begin
      checking_r    <= 1'b1;
      released_r    <= released_r || i_release;
      busy_r        <= i_partition_busy;
      open_r        <= window_open;
      clamp_r       <= clamp;
      rst_req_r     <= part_rst_req;
      span_r        <= (span_r || window_open) && !part_rst_req;
      held_before_r <= !released_r;
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // before the session ends the reset is released only inside the window
      reset_held_outside_window :
      assert (!(held_before_r && !rst_req_r && !(clamp_r && (open_r || window_open || span_r))));

      // the partition is isolated while its window is open
      clamp_while_open : assert (!(window_open && !clamp));

      // reset and clamp removal wait for the running test to finish
      reset_after_idle : assert (!(part_rst_req && !rst_req_r && busy_r));
      unclamp_after_idle : assert (!(!clamp && clamp_r && busy_r));
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, and the scheduler starts a test only on a
  // window that was open in the cycle before the busy flag rises
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    if (checking_r && i_rst_n) begin
      assume (!(i_partition_busy && !busy_r && !open_r));
    end
  end

  // induction helpers, the outputs against the state
  logic [3:0] state;

  assign state = u_dut.state_r;

  always_comb begin
    if (checking_r && i_rst_n) begin
      reset_state :
      assert (part_rst_req == (state == 4'd0 || state == 4'd1 || state == 4'd5 ||
                               state == 4'd11 || state == 4'd12 || state == 4'd15));
      clamp_state :
      assert (clamp == (state == 4'd1 || state == 4'd2 || state == 4'd3 || state == 4'd4 ||
                        state == 4'd5 || state == 4'd8 || state == 4'd9 || state == 4'd10 ||
                        state == 4'd11 || state == 4'd15));
      open_state : assert (window_open == (state == 4'd3 || state == 4'd9));
      if (!released_r) begin
        offline_before_release : assert (state <= 4'd5 || state == 4'd15);
      end
      if (state == 4'd4 || state == 4'd5) begin
        closing_span : assert (span_r || open_r);
      end
      if (state == 4'd2) begin
        opening_held : assert (rst_req_r && clamp_r);
      end
      if (state == 4'd10 || state == 4'd11 || state == 4'd12) begin
        online_closing_idle : assert (!window_open);
      end
      if (state == 4'd11) begin
        online_reset_after_idle : assert (!busy_r);
      end
      if (state == 4'd5) begin
        offline_reset_after_idle : assert (!busy_r);
      end
    end
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (!released_r && window_open && i_partition_busy);
      cover (!released_r && span_r && !window_open && !part_rst_req && i_partition_busy);
      cover (released_r && state == 4'd12);
      cover (state == 4'd15 && clamp);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // isolation
  reset_held_outside_window_a :
  assert property (held_before_r && !rst_req_r |-> clamp_r && (open_r || window_open || span_r));
  clamp_while_open_a :
  assert property (window_open |-> clamp);
  reset_after_idle_a :
  assert property ($rose(part_rst_req) |-> !$past(i_partition_busy));
  unclamp_after_idle_a :
  assert property ($fell(clamp) |-> !$past(i_partition_busy));
`endif

endmodule
