module mbst_formal_clk_capture #(
    parameter int TIMEOUT_CYCLES = 6,
    parameter bit DONE_BEHAVES = 1'b0,
    parameter int DONE_DELAY = 3,
    parameter int ACK_BOUND = 2 * DONE_DELAY + 3,
    parameter bit CHECK_TIMEOUT = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_capture_req,
    input logic [mbst_pkg::PULSE_MASK_W-1:0] i_capture_mask,
    input logic i_capture_los,
    input logic i_cap_done
);

  localparam int MASK_W = mbst_pkg::PULSE_MASK_W;

  localparam int AGE_W = $clog2(TIMEOUT_CYCLES + ACK_BOUND + 4);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam logic [AGE_W-1:0] STUCK_AGE = AGE_W'(TIMEOUT_CYCLES + 1);
  localparam int LAG_W = $clog2(DONE_DELAY + 2);
  localparam int TIMER_W = $clog2(TIMEOUT_CYCLES + 1);

  logic capture_ack;
  logic capture_busy;
  logic capture_stuck;
  logic stuck_event;
  logic cap_req;
  logic [MASK_W-1:0] cap_mask;
  logic cap_los;
  logic launch_sample;

  mbst_clk_capture #(
      .TIMEOUT_CYCLES(TIMEOUT_CYCLES)
  ) u_dut (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .i_capture_req  (i_capture_req),
      .i_capture_mask (i_capture_mask),
      .i_capture_los  (i_capture_los),
      .o_launch_sample(launch_sample),
      .o_capture_ack  (capture_ack),
      .o_capture_busy (capture_busy),
      .o_capture_stuck(capture_stuck),
      .o_stuck_event  (stuck_event),
      .o_cap_req      (cap_req),
      .o_cap_mask     (cap_mask),
      .o_cap_los      (cap_los),
      .i_cap_done     (i_cap_done)
  );

  // previous cycle
  logic checking_r;
  logic capture_req_r;
  logic capture_ack_r;
  logic capture_stuck_r;
  logic stuck_event_r;
  logic cap_req_r;
  logic cap_done_r;
  logic launch_sample_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r      <= 1'b0;
      capture_req_r   <= 1'b0;
      capture_ack_r   <= 1'b0;
      capture_stuck_r <= 1'b0;
      stuck_event_r   <= 1'b0;
      cap_req_r       <= 1'b0;
      cap_done_r      <= 1'b0;
      launch_sample_r <= 1'b0;
    end else begin
      checking_r      <= 1'b1;
      capture_req_r   <= i_capture_req;
      capture_ack_r   <= capture_ack;
      capture_stuck_r <= capture_stuck;
      stuck_event_r   <= stuck_event;
      cap_req_r       <= cap_req;
      cap_done_r      <= i_cap_done;
      launch_sample_r <= launch_sample;
    end
  end

  // transaction monitor
  // A transaction runs from the rise of the lbist request to its acknowledge.
  // The flags record the four phases seen so far on the partition side, and whether the
  // launch sample has been given.
  logic              pending_r;
  logic              acked_r;
  logic [ AGE_W-1:0] age_r;
  logic [MASK_W-1:0] mask_r;
  logic              los_r;
  logic              launch_seen_r;
  logic              req_seen_r;
  logic              done_seen_r;
  logic              low_seen_r;
  logic              request_rise;

  assign request_rise = i_capture_req && !capture_req_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pending_r     <= 1'b0;
      acked_r       <= 1'b0;
      age_r         <= '0;
      mask_r        <= '0;
      los_r         <= 1'b0;
      launch_seen_r <= 1'b0;
      req_seen_r    <= 1'b0;
      done_seen_r   <= 1'b0;
      low_seen_r    <= 1'b0;
    end else if (request_rise) begin
      pending_r     <= 1'b1;
      acked_r       <= 1'b0;
      age_r         <= AGE_W'(1);
      mask_r        <= i_capture_mask;
      los_r         <= i_capture_los;
      launch_seen_r <= launch_sample;
      req_seen_r    <= 1'b0;
      done_seen_r   <= 1'b0;
      low_seen_r    <= 1'b0;
    end else begin
      if (capture_ack) begin
        pending_r <= 1'b0;
        acked_r   <= 1'b1;
      end
      if (!i_capture_req) begin
        acked_r <= 1'b0;
      end
      if (age_r != AGE_MAX) begin
        age_r <= age_r + AGE_W'(1);
      end
      launch_seen_r <= launch_seen_r || launch_sample;
      req_seen_r <= req_seen_r || cap_req;
      done_seen_r <= done_seen_r || (cap_req && i_cap_done);
      low_seen_r <= low_seen_r || (done_seen_r && !cap_req && !i_cap_done);
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // four-phase order on the partition side
      request_rises_on_low_done : assert (!(cap_req && !cap_req_r && cap_done_r));
      request_held_until_done : assert (!(cap_req_r && !cap_req && !cap_done_r && !capture_stuck));
      request_fields_held : assert (!(cap_req && (cap_mask != mask_r || cap_los != los_r)));
      request_fields_zero : assert (!(!cap_req && (cap_mask != '0 || cap_los)));
      request_mask_nonzero : assert (!(cap_req && cap_mask == '0));

      // launch sample, only in the cycle before a launch-on-shift request rises, once per request
      launch_before_rise : assert (launch_sample_r == (cap_req && !cap_req_r && cap_los));
      launch_once : assert (!(launch_sample && !request_rise && launch_seen_r));
      launch_for_los : assert (!(capture_ack && los_r && !launch_seen_r));

      // one acknowledge per request, after the full handshake
      ack_after_handshake : assert (!(capture_ack && !(pending_r && req_seen_r && low_seen_r)));
      ack_once : assert (!(capture_ack && acked_r));
      ack_pulse : assert (!(capture_ack && capture_ack_r));
      busy_through_request : assert (capture_busy == (pending_r || capture_stuck));

      // timeout
      if (CHECK_TIMEOUT) begin
        stuck_at_timeout :
        assert (!(pending_r && !capture_ack && age_r == STUCK_AGE && !capture_stuck));
      end
      stuck_not_early :
      assert (!(capture_stuck && !capture_stuck_r && !(pending_r && age_r >= STUCK_AGE)));
      stuck_event_before_stuck : assert ((capture_stuck && !capture_stuck_r) == stuck_event_r);
      stuck_kept : assert (!(capture_stuck_r && !capture_stuck));
      stuck_quiet : assert (!(capture_stuck && (cap_req || capture_ack)));

      // progress with a partition that answers within DONE_DELAY cycles
      if (DONE_BEHAVES) begin
        ack_in_bound : assert (!(pending_r && age_r > AGE_W'(ACK_BOUND)));
        never_stuck : assert (!capture_stuck);
      end
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;
  logic [MASK_W-1:0] capture_mask_r;
  logic capture_los_r;

  always_ff @(posedge i_clk) begin
    initial_r      <= 1'b0;
    capture_mask_r <= i_capture_mask;
    capture_los_r  <= i_capture_los;
  end

  // environment: reset first, then the lbist side holds its request until the
  // acknowledge or a stuck channel, drops it after the acknowledge, and keeps
  // a mask other than 0 and the launch mode with it
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_rst_n);
    end
    if (checking_r) begin
      assume (!(capture_req_r && !capture_ack_r && !capture_stuck_r && !i_capture_req));
      assume (!(capture_ack_r && i_capture_req));
      assume (!(capture_req_r && i_capture_req &&
                (i_capture_mask != capture_mask_r || i_capture_los != capture_los_r)));
    end
    if (i_capture_req) begin
      assume (i_capture_mask != '0);
    end
  end

  // a partition that answers: done moves only toward the request and lags it
  // by at most DONE_DELAY cycles
  if (DONE_BEHAVES) begin : g_partner
    logic [LAG_W-1:0] lag_r;

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        lag_r <= '0;
      end else if (i_cap_done != cap_req) begin
        lag_r <= lag_r + LAG_W'(1);
      end else begin
        lag_r <= '0;
      end
    end

    always_comb begin
      if (!i_rst_n) begin
        assume (!i_cap_done);
      end else begin
        assume (i_cap_done == cap_done_r || i_cap_done == cap_req_r);
        assume (!(lag_r == LAG_W'(DONE_DELAY) && i_cap_done != cap_req));
      end
    end
  end

  // induction helpers
  always_comb begin
    if (checking_r && i_rst_n) begin
      if (pending_r && !capture_stuck && age_r <= STUCK_AGE) begin
        timer_matches :
        assert (u_dut.state_r == 3'd0 || u_dut.timer_r == TIMER_W'(age_r - AGE_W'(1)));
      end
      if (CHECK_TIMEOUT && pending_r && !capture_stuck) begin
        age_in_range : assert (age_r <= STUCK_AGE);
      end
      if (!pending_r) begin
        idle_between : assert (u_dut.state_r == 3'd0 || u_dut.state_r == 3'd5);
      end
      pending_not_acked : assert (!(pending_r && acked_r));
      if (pending_r && capture_req_r) begin
        fields_follow_request : assert (capture_mask_r == mask_r && capture_los_r == los_r);
      end
      if (pending_r && u_dut.state_r == 3'd1) begin
        launch_waits : assert (!launch_seen_r);
      end
      if (pending_r && (u_dut.state_r inside {3'd2, 3'd3, 3'd4})) begin
        launch_given : assert (launch_seen_r == los_r && mask_r != '0);
      end
      pending_held : assert (!(pending_r && !capture_req_r && !capture_stuck));
      stuck_state : assert (capture_stuck == (u_dut.state_r == 3'd5));
      request_state : assert (cap_req == (u_dut.state_r == 3'd2));
      drop_state : assert (u_dut.state_r != 3'd3 || (done_seen_r && req_seen_r && !cap_req));
      ack_state : assert (capture_ack == (u_dut.state_r == 3'd4));
      if (u_dut.state_r == 3'd4) begin
        ack_state_flags : assert (pending_r && req_seen_r && low_seen_r && !acked_r);
      end
      if (u_dut.state_r == 3'd1) begin
        wait_state_flags : assert (pending_r && !req_seen_r);
      end
      if (u_dut.state_r == 3'd2) begin
        request_state_flags : assert (pending_r && !done_seen_r);
      end
    end
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (capture_ack);
      cover (capture_ack && los_r);
      if (DONE_BEHAVES) begin
        cover (capture_ack && age_r == AGE_W'(ACK_BOUND));
      end else begin
        cover (capture_stuck);
        cover (launch_sample && u_dut.state_r == 3'd1);
      end
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // four-phase order
  request_rises_on_low_done_a :
  assert property ($rose(cap_req) |-> !$past(i_cap_done));
  request_held_until_done_a :
  assert property (cap_req && !i_cap_done |=> cap_req || capture_stuck);
  request_fields_held_a :
  assert property (cap_req |-> cap_mask == mask_r && cap_los == los_r);
  request_fields_zero_a :
  assert property (!cap_req |-> cap_mask == '0 && !cap_los);
  request_mask_nonzero_a :
  assert property (cap_req |-> cap_mask != '0);
  launch_before_rise_a :
  assert property (launch_sample |=> $rose(cap_req) && cap_los);
  launch_at_rise_a :
  assert property ($rose(cap_req) && cap_los |-> $past(launch_sample));
  launch_once_a :
  assert property (launch_sample && !request_rise |-> !launch_seen_r);
  launch_for_los_a :
  assert property (capture_ack && los_r |-> launch_seen_r);
  ack_after_handshake_a :
  assert property (capture_ack |-> pending_r && req_seen_r && low_seen_r);
  ack_once_a :
  assert property (capture_ack |-> !acked_r);
  ack_pulse_a :
  assert property (capture_ack |=> !capture_ack);
  busy_through_request_a :
  assert property (capture_busy == (pending_r || capture_stuck));
  if (CHECK_TIMEOUT) begin : g_timeout
    stuck_at_timeout_a :
    assert property (pending_r && !capture_ack && age_r == STUCK_AGE |-> capture_stuck);
  end
  stuck_not_early_a :
  assert property ($rose(capture_stuck) |-> pending_r && age_r >= STUCK_AGE);
  stuck_event_before_stuck_a :
  assert property (stuck_event |=> $rose(capture_stuck));
  stuck_after_event_a :
  assert property ($rose(capture_stuck) |-> $past(stuck_event));
  stuck_kept_a :
  assert property (capture_stuck |=> capture_stuck);
  stuck_quiet_a :
  assert property (capture_stuck |-> !cap_req && !capture_ack);
  if (DONE_BEHAVES) begin : g_progress
    ack_in_bound_a :
    assert property (pending_r |-> age_r <= AGE_W'(ACK_BOUND));
    never_stuck_a :
    assert property (!capture_stuck);
  end
`endif

endmodule
