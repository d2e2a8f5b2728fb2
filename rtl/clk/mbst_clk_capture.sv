module mbst_clk_capture #(
    parameter int TIMEOUT_CYCLES = mbst_pkg::CAPTURE_TIMEOUT_CYCLES
) (
    input logic i_clk,
    input logic i_rst_n,

    // lbist side
    input  logic                              i_capture_req,
    input  logic [mbst_pkg::PULSE_MASK_W-1:0] i_capture_mask,
    input  logic                              i_capture_los,
    output logic                              o_launch_sample,
    output logic                              o_capture_ack,
    output logic                              o_capture_busy,
    output logic                              o_capture_stuck,
    output logic                              o_stuck_event,

    // partition clock controller, i_cap_done already synchronized
    output logic o_cap_req,
    output logic [mbst_pkg::PULSE_MASK_W-1:0] o_cap_mask,
    output logic o_cap_los,
    input logic i_cap_done
);

  localparam int TIMER_W = $clog2(TIMEOUT_CYCLES + 1);
  localparam logic [TIMER_W-1:0] TIMER_LAST = TIMER_W'(TIMEOUT_CYCLES - 1);

  typedef enum logic [2:0] {
    CAP_IDLE     = 3'd0,
    CAP_WAIT_LOW = 3'd1,
    CAP_REQUEST  = 3'd2,
    CAP_DROP     = 3'd3,
    CAP_ACK      = 3'd4,
    CAP_STUCK    = 3'd5
  } capture_state_e;

  capture_state_e state_r;
  capture_state_e state_nxt;
  logic [TIMER_W-1:0] timer_r;
  logic [TIMER_W-1:0] timer_nxt;
  logic in_handshake;
  logic timer_expired;
  logic request_rise;
  logic cap_req_r;
  logic [mbst_pkg::PULSE_MASK_W-1:0] cap_mask_r;
  logic [mbst_pkg::PULSE_MASK_W-1:0] cap_mask_nxt;
  logic cap_los_r;
  logic cap_los_nxt;
  logic ack_r;
  logic busy_r;
  logic stuck_r;

  assign in_handshake = (state_r == CAP_WAIT_LOW) || (state_r == CAP_REQUEST) ||
                        (state_r == CAP_DROP);
  assign timer_expired = timer_r == TIMER_LAST;
  assign request_rise = (state_r != CAP_REQUEST) && (state_nxt == CAP_REQUEST);

  // handshake sequencing
  // The timeout is checked ahead of done, so a done that moves in the last
  // timer cycle cannot carry the timer past its only compare value.
  always_comb begin
    state_nxt = state_r;
    case (state_r)
      CAP_IDLE: begin
        if (i_capture_req) begin
          // a done level left over from a broken handshake must fall before a new request
          state_nxt = i_cap_done ? CAP_WAIT_LOW : CAP_REQUEST;
        end
      end
      CAP_WAIT_LOW: begin
        if (timer_expired) begin
          state_nxt = CAP_STUCK;
        end else if (!i_cap_done) begin
          state_nxt = CAP_REQUEST;
        end
      end
      CAP_REQUEST: begin
        if (timer_expired) begin
          state_nxt = CAP_STUCK;
        end else if (i_cap_done) begin
          state_nxt = CAP_DROP;
        end
      end
      CAP_DROP: begin
        if (timer_expired) begin
          state_nxt = CAP_STUCK;
        end else if (!i_cap_done) begin
          state_nxt = CAP_ACK;
        end
      end
      CAP_ACK:   state_nxt = CAP_IDLE;
      CAP_STUCK: state_nxt = CAP_STUCK;
      default:   state_nxt = CAP_STUCK;
    endcase
  end

  // handshake timer
  always_comb begin
    timer_nxt = '0;
    if (in_handshake) begin
      timer_nxt = timer_r + TIMER_W'(1'b1);
    end
  end

  // mask and launch mode follow the request
  always_comb begin
    cap_mask_nxt = '0;
    cap_los_nxt  = 1'b0;
    if (request_rise) begin
      cap_mask_nxt = i_capture_mask;
      cap_los_nxt  = i_capture_los;
    end else if (state_nxt == CAP_REQUEST) begin
      cap_mask_nxt = cap_mask_r;
      cap_los_nxt  = cap_los_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r    <= CAP_IDLE;
      timer_r    <= '0;
      cap_req_r  <= 1'b0;
      cap_mask_r <= '0;
      cap_los_r  <= 1'b0;
      ack_r      <= 1'b0;
      busy_r     <= 1'b0;
      stuck_r    <= 1'b0;
    end else begin
      state_r    <= state_nxt;
      timer_r    <= timer_nxt;
      cap_req_r  <= state_nxt == CAP_REQUEST;
      cap_mask_r <= cap_mask_nxt;
      cap_los_r  <= cap_los_nxt;
      ack_r      <= state_nxt == CAP_ACK;
      busy_r     <= state_nxt != CAP_IDLE;
      stuck_r    <= state_nxt == CAP_STUCK;
    end
  end

  assign o_cap_req = cap_req_r;
  assign o_cap_mask = cap_mask_r;
  assign o_cap_los = cap_los_r;
  assign o_capture_ack = ack_r;
  assign o_capture_busy = busy_r;
  assign o_capture_stuck = stuck_r;
  assign o_stuck_event = in_handshake && (state_nxt == CAP_STUCK);

  // The scan-out bit moved by the launch shift is sampled on the edge that raises o_cap_req,
  // the last edge before the clock controller can see the request.
  assign o_launch_sample = request_rise && i_capture_los;

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // four-phase order and stuck channel
  assert property (o_capture_ack |=> !o_capture_ack);
  assert property (o_capture_ack |-> !o_cap_req);
  assert property ($rose(o_cap_req) |-> !$past(i_cap_done));
  assert property (o_cap_req |-> o_capture_busy);
  assert property (o_capture_stuck |=> o_capture_stuck);
  assert property (o_capture_stuck |-> !o_cap_req && !o_capture_ack);

  // request fields
  assert property (o_cap_req |-> o_cap_mask != '0);
  assert property (!o_cap_req |-> o_cap_mask == '0 && !o_cap_los);
  assert property (o_cap_req && $past(o_cap_req) |-> $stable(o_cap_mask) && $stable(o_cap_los));
  assert property (request_rise |-> i_capture_mask != '0);

  // one launch sample per launch-on-shift request, in the cycle before it rises
  assert property (o_launch_sample |=> $rose(o_cap_req) && o_cap_los);
  assert property ($rose(o_cap_req) && o_cap_los |-> $past(o_launch_sample));
  assert property (o_launch_sample |-> !o_cap_req && i_capture_req);
`endif

endmodule
