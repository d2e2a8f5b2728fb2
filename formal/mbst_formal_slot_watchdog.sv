module mbst_formal_slot_watchdog
  import mbst_pkg::*;
(
    input logic              i_clk,
    input logic              i_rst_n,
    input logic              i_start,
    input logic [WDOG_W-1:0] i_bound,
    input logic              i_pause,
    input logic              i_done
);

  localparam int UNIT_W = $clog2(WDOG_UNIT_CYCLES);
  localparam int ELAPSED_W = WDOG_W + UNIT_W + 1;
  localparam logic [ELAPSED_W-1:0] ELAPSED_MAX = '1;

  logic expired;

  mbst_slot_watchdog u_dut (
      .i_clk    (i_clk),
      .i_rst_n  (i_rst_n),
      .i_start  (i_start),
      .i_bound  (i_bound),
      .i_pause  (i_pause),
      .i_done   (i_done),
      .o_expired(expired)
  );

  // reference timer
  // live_r: started, and neither done nor an expiry seen since the start
  // elapsed_r: one plus the cycles counted since the start, paused cycles left out
  logic                 checking_r;
  logic                 live_r;
  logic                 fired_r;
  logic                 done_seen_r;
  logic [ELAPSED_W-1:0] elapsed_r;
  logic [ELAPSED_W-1:0] limit_r;
  logic                 expect_expiry;

  assign expect_expiry = live_r && elapsed_r == limit_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r  <= 1'b0;
      live_r      <= 1'b0;
      fired_r     <= 1'b0;
      done_seen_r <= 1'b0;
      elapsed_r   <= '0;
      limit_r     <= '0;
    end else begin
      checking_r <= 1'b1;
      if (i_start) begin
        live_r      <= 1'b1;
        fired_r     <= 1'b0;
        done_seen_r <= 1'b0;
        elapsed_r   <= ELAPSED_W'(1);
        // a bound of zero counts as 65,536 units
        limit_r     <= (i_bound == '0 ? ELAPSED_W'(1) << WDOG_W : ELAPSED_W'(i_bound)) << UNIT_W;
      end else begin
        live_r      <= live_r && !i_done && !expect_expiry;
        fired_r     <= fired_r || expired;
        done_seen_r <= done_seen_r || i_done;
        if (elapsed_r != ELAPSED_MAX && !i_pause) begin
          elapsed_r <= elapsed_r + ELAPSED_W'(1);
        end
      end
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      expiry_exact : assert (expired == expect_expiry);
      expiry_once : assert (!(expired && fired_r));
      expiry_not_after_done : assert (!(expired && done_seen_r));
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, and a slot is started only with its completion withdrawn
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    assume (!(i_start && i_done));
  end

  // induction helpers, the timer state against the reference
  logic [   WDOG_W-1:0] bound_r;
  logic [UNIT_W+WDOG_W-1:0] ticks;

  always_ff @(posedge i_clk) begin
    if (i_start) begin
      bound_r <= i_bound;
    end
  end

  assign ticks = (UNIT_W + WDOG_W)'(elapsed_r - ELAPSED_W'(1));

  always_comb begin
    if (checking_r && i_rst_n) begin
      armed_matches : assert (u_dut.armed_r == (live_r && !expect_expiry));
      live_clean : assert (!(live_r && (fired_r || done_seen_r)));
      if (live_r) begin
        prescale_matches : assert (u_dut.prescale_r == ticks[UNIT_W-1:0]);
        units_match : assert (u_dut.units_left_r == bound_r - ticks[UNIT_W+:WDOG_W]);
        within_limit : assert (elapsed_r <= limit_r);
        limit_matches :
        assert (limit_r == (bound_r == '0 ? ELAPSED_W'(1) << WDOG_W : ELAPSED_W'(bound_r)) << UNIT_W);
      end
    end
  end

  // The cover task runs without pauses. With pauses the solver takes minutes to refute the
  // depths before the first expiry, so paused expiries are left to the proof and the
  // simulation, which counts pauses on the cycle that decides an expiry.
`ifdef COVER_NO_PAUSE
  always_comb begin
    assume (!i_pause);
  end
`endif

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (expired && bound_r == WDOG_W'(1));
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  expiry_exact_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
                   live_r && elapsed_r == limit_r |-> expired);
  expiry_only_at_bound_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r)
                   expired |-> live_r && elapsed_r == limit_r);
  expiry_once_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) expired |-> !fired_r);
  expiry_not_after_done_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n || !checking_r) expired |-> !done_seen_r);
`endif

endmodule
