module mbst_clk #(
    parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS
) (
    input logic i_clk,
    input logic i_rst_n,
    input mbst_pkg::config_t i_config,

    // pll and clock select
    output logic o_pll_req,
    input  logic i_pll_lock,
    output logic o_clk_sel_req,
    input  logic i_clk_sel_ack,

    // requesters
    input  logic [NUM_PARTITIONS-1:0] i_at_speed,
    input  logic                      i_osc_pll_need,
    output logic                      o_clock_ready,
    output logic                      o_pll_ready,

    // capture channels
    input logic [NUM_PARTITIONS-1:0] i_capture_req,
    input logic [NUM_PARTITIONS-1:0][mbst_pkg::PULSE_MASK_W-1:0] i_capture_mask,
    input logic [NUM_PARTITIONS-1:0] i_capture_los,
    output logic [NUM_PARTITIONS-1:0] o_launch_sample,
    output logic [NUM_PARTITIONS-1:0] o_capture_ack,
    output logic [NUM_PARTITIONS-1:0] o_capture_busy,
    output logic [NUM_PARTITIONS-1:0] o_capture_stuck,
    output logic [NUM_PARTITIONS-1:0] o_cap_req,
    output logic [NUM_PARTITIONS-1:0][mbst_pkg::PULSE_MASK_W-1:0] o_cap_mask,
    output logic [NUM_PARTITIONS-1:0] o_cap_los,
    input logic [NUM_PARTITIONS-1:0] i_cap_done,

    // events
    output logic                 o_lock_lost,
    output logic                 o_lock_timeout,
    output logic                 o_clksel_timeout,
    output mbst_pkg::fault_vec_t o_fault_events
);

  localparam int STABLE_W = $clog2(mbst_pkg::LOCK_STABLE_CYCLES);
  localparam logic [STABLE_W-1:0] STABLE_LAST = STABLE_W'(mbst_pkg::LOCK_STABLE_CYCLES - 1);
  localparam int UNIT_W = $clog2(mbst_pkg::WDOG_UNIT_CYCLES);
  localparam int LOCK_TIMER_W = 16 + UNIT_W;
  localparam int SELECT_TIMER_W = 16;
  localparam int REQUESTERS = NUM_PARTITIONS + 1;

  typedef enum logic [2:0] {
    PLL_IDLE     = 3'd0,
    PLL_LOCKING  = 3'd1,
    PLL_LOCKED   = 3'd2,
    PLL_SELECT   = 3'd3,
    PLL_SWITCHED = 3'd4,
    PLL_DESELECT = 3'd5,
    PLL_RESTORE  = 3'd6,
    PLL_BLOCKED  = 3'd7
  } pll_state_e;

  // input synchronizers
  logic lock_sync;
  logic select_ack_sync;
  logic [NUM_PARTITIONS-1:0] cap_done_sync;

  mbst_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_lock_sync (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(i_pll_lock),
      .o_q(lock_sync)
  );

  mbst_sync #(
      .WIDTH(1),
      .STAGES(2),
      .RESET_VALUE(1'b0)
  ) u_select_ack_sync (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(i_clk_sel_ack),
      .o_q(select_ack_sync)
  );

  // done reads as high until it has been sampled, so a done left high across a reset is
  // waited out before the first request instead of being taken as the next capture
  mbst_sync #(
      .WIDTH(NUM_PARTITIONS),
      .STAGES(2),
      .RESET_VALUE('1)
  ) u_cap_done_sync (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(i_cap_done),
      .o_q(cap_done_sync)
  );

  // pll state
  pll_state_e state_r;
  pll_state_e state_nxt;
  logic [STABLE_W-1:0] stable_r;
  logic [STABLE_W-1:0] stable_nxt;
  logic [LOCK_TIMER_W-1:0] lock_timer_r;
  logic [LOCK_TIMER_W-1:0] lock_timer_nxt;
  logic [SELECT_TIMER_W-1:0] select_timer_r;
  logic [SELECT_TIMER_W-1:0] select_timer_nxt;
  logic [NUM_PARTITIONS-1:0] select_held_r;
  logic [NUM_PARTITIONS-1:0] select_held_nxt;
  logic [REQUESTERS-1:0] held_r;
  logic [REQUESTERS-1:0] held_nxt;
  logic pll_req_r;
  logic pll_ready_r;
  logic clk_sel_req_r;
  logic clock_ready_r;
  logic lock_lost_r;
  logic lock_timeout_r;
  logic clksel_timeout_r;

  logic at_speed_any;
  logic pll_needed;
  logic [REQUESTERS-1:0] requesters;
  logic [REQUESTERS-1:0] held_now;
  logic qualified;
  logic lock_expired;
  logic select_expired;
  logic select_hold;
  logic select_wait;
  logic lock_lost_nxt;
  logic lock_timeout_nxt;
  logic clksel_timeout_nxt;

  assign at_speed_any = |i_at_speed;
  assign pll_needed = at_speed_any || i_osc_pll_need;
  assign requesters = {i_osc_pll_need, i_at_speed};
  assign held_now = held_r & requesters;
  assign qualified = lock_sync && (stable_r == STABLE_LAST);
  assign lock_expired = lock_timer_r == '0;
  assign select_expired = select_timer_r == '0;
  assign select_hold = |(select_held_r & i_at_speed);
  assign select_wait = at_speed_any && !select_hold && select_ack_sync;

  // request, qualification and select handshake
  always_comb begin
    state_nxt = state_r;
    lock_lost_nxt = 1'b0;
    lock_timeout_nxt = 1'b0;
    clksel_timeout_nxt = 1'b0;
    case (state_r)
      PLL_IDLE: begin
        if (pll_needed) begin
          state_nxt = PLL_LOCKING;
        end
      end
      PLL_LOCKING: begin
        if (!pll_needed) begin
          state_nxt = PLL_IDLE;
        end else if (qualified) begin
          state_nxt = PLL_LOCKED;
        end else if (lock_expired) begin
          state_nxt = PLL_BLOCKED;
          lock_timeout_nxt = 1'b1;
        end
      end
      PLL_LOCKED: begin
        if (!lock_sync) begin
          state_nxt = PLL_BLOCKED;
          lock_lost_nxt = 1'b1;
        end else if (at_speed_any && !select_hold && !select_ack_sync) begin
          state_nxt = PLL_SELECT;
        end else if (select_wait && select_expired) begin
          clksel_timeout_nxt = 1'b1;
        end else if (!pll_needed) begin
          state_nxt = PLL_IDLE;
        end
      end
      PLL_SELECT: begin
        if (!lock_sync) begin
          state_nxt = PLL_RESTORE;
          lock_lost_nxt = 1'b1;
        end else if (select_ack_sync) begin
          state_nxt = PLL_SWITCHED;
        end else if (!at_speed_any) begin
          state_nxt = PLL_DESELECT;
        end else if (select_expired) begin
          state_nxt = PLL_LOCKED;
          clksel_timeout_nxt = 1'b1;
        end
      end
      PLL_SWITCHED: begin
        if (!lock_sync) begin
          state_nxt = PLL_RESTORE;
          lock_lost_nxt = 1'b1;
        end else if (!at_speed_any) begin
          state_nxt = PLL_DESELECT;
        end
      end
      PLL_DESELECT: begin
        if (!lock_sync) begin
          state_nxt = PLL_RESTORE;
          lock_lost_nxt = 1'b1;
        end else if (!select_ack_sync) begin
          state_nxt = PLL_LOCKED;
        end else if (select_expired) begin
          state_nxt = PLL_LOCKED;
          clksel_timeout_nxt = 1'b1;
        end
      end
      PLL_RESTORE: begin
        if (!select_ack_sync) begin
          state_nxt = PLL_BLOCKED;
        end else if (select_expired) begin
          state_nxt = PLL_BLOCKED;
          clksel_timeout_nxt = 1'b1;
        end
      end
      PLL_BLOCKED: begin
        if (held_now == '0) begin
          state_nxt = PLL_IDLE;
        end
      end
      default: state_nxt = PLL_BLOCKED;
    endcase
  end

  // only the requesters present at a lock event keep the request blocked, so an oscillator
  // need that arrives after the event is served once they have let go
  always_comb begin
    held_nxt = held_now;
    if (lock_lost_nxt || lock_timeout_nxt) begin
      held_nxt = requesters;
    end
  end

  // consecutive lock cycles, counted only while locking
  always_comb begin
    stable_nxt = '0;
    if ((state_r == PLL_LOCKING) && lock_sync && !qualified) begin
      stable_nxt = stable_r + STABLE_W'(1'b1);
    end
  end

  // timers count down from the programmed bound
  always_comb begin
    lock_timer_nxt = lock_timer_r;
    if (state_r != PLL_LOCKING) begin
      lock_timer_nxt = {i_config.lock_timeout, UNIT_W'(0)};
    end else if (!lock_expired) begin
      lock_timer_nxt = lock_timer_r - LOCK_TIMER_W'(1'b1);
    end
  end

  // in PLL_LOCKED the timer runs only while an at-speed test waits for the acknowledge to fall
  always_comb begin
    select_timer_nxt = select_timer_r;
    if ((state_nxt != state_r) || ((state_r == PLL_LOCKED) && !select_wait)) begin
      select_timer_nxt = i_config.clksel_timeout;
    end else if (!select_expired) begin
      select_timer_nxt = select_timer_r - SELECT_TIMER_W'(1'b1);
    end
  end

  // the at-speed requesters of a select timeout get no new select until they let go
  always_comb begin
    select_held_nxt = select_held_r & i_at_speed;
    if (clksel_timeout_nxt) begin
      select_held_nxt = i_at_speed;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r          <= PLL_IDLE;
      stable_r         <= '0;
      lock_timer_r     <= '0;
      select_timer_r   <= '0;
      select_held_r    <= '0;
      held_r           <= '0;
      pll_req_r        <= 1'b0;
      pll_ready_r      <= 1'b0;
      clk_sel_req_r    <= 1'b0;
      clock_ready_r    <= 1'b0;
      lock_lost_r      <= 1'b0;
      lock_timeout_r   <= 1'b0;
      clksel_timeout_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      stable_r <= stable_nxt;
      lock_timer_r <= lock_timer_nxt;
      select_timer_r <= select_timer_nxt;
      select_held_r <= select_held_nxt;
      held_r <= held_nxt;
      pll_req_r <= (state_nxt != PLL_IDLE) && (state_nxt != PLL_BLOCKED);
      pll_ready_r <= (state_nxt == PLL_LOCKED) || (state_nxt == PLL_SELECT) ||
          (state_nxt == PLL_SWITCHED) || (state_nxt == PLL_DESELECT);
      clk_sel_req_r <= (state_nxt == PLL_SELECT) || (state_nxt == PLL_SWITCHED);
      clock_ready_r <= state_nxt == PLL_SWITCHED;
      lock_lost_r <= lock_lost_nxt;
      lock_timeout_r <= lock_timeout_nxt;
      clksel_timeout_r <= clksel_timeout_nxt;
    end
  end

  assign o_pll_req = pll_req_r;
  assign o_pll_ready = pll_ready_r;
  assign o_clk_sel_req = clk_sel_req_r;
  assign o_clock_ready = clock_ready_r;
  assign o_lock_lost = lock_lost_r;
  assign o_lock_timeout = lock_timeout_r;
  assign o_clksel_timeout = clksel_timeout_r;

  // capture channels
  logic [NUM_PARTITIONS-1:0] stuck_event;
  logic capture_timeout_r;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_capture
    mbst_clk_capture #(
        .TIMEOUT_CYCLES(mbst_pkg::CAPTURE_TIMEOUT_CYCLES)
    ) u_capture (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_capture_req(i_capture_req[p]),
        .i_capture_mask(i_capture_mask[p]),
        .i_capture_los(i_capture_los[p]),
        .o_launch_sample(o_launch_sample[p]),
        .o_capture_ack(o_capture_ack[p]),
        .o_capture_busy(o_capture_busy[p]),
        .o_capture_stuck(o_capture_stuck[p]),
        .o_stuck_event(stuck_event[p]),
        .o_cap_req(o_cap_req[p]),
        .o_cap_mask(o_cap_mask[p]),
        .o_cap_los(o_cap_los[p]),
        .i_cap_done(cap_done_sync[p])
    );
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_timeout_r <= 1'b0;
    end else begin
      capture_timeout_r <= |stuck_event;
    end
  end

  // fault events
  always_comb begin
    o_fault_events = '0;
    o_fault_events[mbst_pkg::FAULT_LOCK_TIMEOUT] = lock_timeout_r;
    o_fault_events[mbst_pkg::FAULT_LOCK_LOSS] = lock_lost_r;
    o_fault_events[mbst_pkg::FAULT_CLKSEL_TIMEOUT] = clksel_timeout_r;
    o_fault_events[mbst_pkg::FAULT_CAPTURE_TIMEOUT] = capture_timeout_r;
  end

  // configuration fields used elsewhere
  logic unused_config;
  assign unused_config = ^{
    i_config.budget,
    i_config.quiesce_debounce,
    i_config.quiesce_timeout,
    i_config.reset_policy,
    i_config.fault_class,
    i_config.fault_irq_enable,
    i_config.session_irq_enable,
    i_config.queue_irq_enable,
    i_config.queue_threshold,
    i_config.fuse_program_enable
  };

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // request hierarchy
  assert property (o_clock_ready |-> o_pll_ready && o_clk_sel_req);
  assert property (o_pll_ready |-> o_pll_req);
  assert property (o_clk_sel_req |-> o_pll_req && o_pll_ready);
  assert property ($rose(o_clk_sel_req) |-> !$past(select_ack_sync));

  // event pulses
  assert property (o_lock_lost |=> !o_lock_lost);
  assert property (o_lock_timeout |=> !o_lock_timeout);
  assert property (o_clksel_timeout |=> !o_clksel_timeout);
  assert property (o_lock_lost |-> !o_pll_ready && !o_clock_ready);
  assert property (o_lock_timeout |-> !o_pll_req && !o_pll_ready);

  // no new request after a lock timeout or loss until the requesters of the event have dropped
  assert property ((state_r == PLL_BLOCKED) |=> !o_pll_req);
  assert property ((state_r == PLL_BLOCKED) && (held_now != '0) |=> state_r == PLL_BLOCKED);
  assert property ((state_r == PLL_BLOCKED) && (held_now == '0) |=> state_r == PLL_IDLE);
`endif

endmodule
