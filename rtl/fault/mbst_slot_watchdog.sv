module mbst_slot_watchdog
  import mbst_pkg::*;
(
    input  logic              i_clk,
    input  logic              i_rst_n,
    input  logic              i_start,
    input  logic [WDOG_W-1:0] i_bound,
    input  logic              i_pause,
    input  logic              i_done,
    output logic              o_expired
);

  localparam int PRESCALE_W = $clog2(WDOG_UNIT_CYCLES);
  localparam logic [PRESCALE_W-1:0] PRESCALE_LAST = PRESCALE_W'(WDOG_UNIT_CYCLES - 1);
  localparam logic [PRESCALE_W-1:0] PRESCALE_FIRE = PRESCALE_W'(WDOG_UNIT_CYCLES - 2);

  logic                  armed_r;
  logic [PRESCALE_W-1:0] prescale_r;
  logic [    WDOG_W-1:0] units_left_r;
  logic                  expired_r;
  logic                  expire;

  // The prescaler restarts with every start, so unit k ends exactly k*1024
  // cycles after the start pulse. The expiry is decided one cycle early and
  // registered, which puts the pulse on exactly bound*1024. A bound of zero
  // wraps and behaves as 65,536 units. A paused cycle is not counted, so it
  // moves the expiry one cycle later.
  assign expire = armed_r && !i_done && !i_pause && units_left_r == WDOG_W'(1) &&
      prescale_r == PRESCALE_FIRE;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r      <= 1'b0;
      prescale_r   <= '0;
      units_left_r <= '0;
      expired_r    <= 1'b0;
    end else begin
      expired_r <= expire && !i_start;
      if (i_start) begin
        armed_r      <= 1'b1;
        prescale_r   <= '0;
        units_left_r <= i_bound;
      end else if (armed_r) begin
        if (i_done || expire) begin
          armed_r <= 1'b0;
        end
        if (!i_pause) begin
          prescale_r <= prescale_r + PRESCALE_W'(1);
          if (prescale_r == PRESCALE_LAST) begin
            units_left_r <= units_left_r - WDOG_W'(1);
          end
        end
      end
    end
  end

  assign o_expired = expired_r;

`ifndef SYNTHESIS
  expired_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expired |=> !o_expired);

  expired_when_armed_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expired |-> $past(armed_r));

  expired_stops_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_expired |-> !armed_r || $past(
      i_start
  ));

  // a slot is started only while idle, so never with its completion pending
  start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> !i_done);
`endif

endmodule
