module mbst_part_channel #(
    parameter bit ONLINE_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // quiesce settings
    input logic [mbst_pkg::QUIESCE_DEBOUNCE_W-1:0] i_quiesce_debounce,
    input logic [ mbst_pkg::QUIESCE_TIMEOUT_W-1:0] i_quiesce_timeout,

    // session control
    input  logic i_session_online,
    input  logic i_window_request,
    input  logic i_close,
    input  logic i_release,
    input  logic i_partition_busy,
    input  logic i_capture_stuck,
    output logic o_window_open,
    output logic o_closed,

    // partition, i_quiesce_ack already synchronized
    input  logic i_quiesce_ack,
    output logic o_quiesce_req,
    output logic o_clamp,
    output logic o_part_rst_req,

    // events
    output logic o_quiesce_lost,
    output logic o_quiesce_timeout
);

  localparam int UNIT_W = $clog2(mbst_pkg::WDOG_UNIT_CYCLES);
  localparam int DEBOUNCE_W = mbst_pkg::QUIESCE_DEBOUNCE_W;
  localparam int QUIESCE_TIMER_W = mbst_pkg::QUIESCE_TIMEOUT_W + UNIT_W;

  typedef enum logic [3:0] {
    PART_HELD        = 4'd0,
    PART_OFF_CLAMP   = 4'd1,
    PART_OFF_RELEASE = 4'd2,
    PART_OFF_OPEN    = 4'd3,
    PART_OFF_WAIT    = 4'd4,
    PART_OFF_RESET   = 4'd5,
    PART_FUNCTIONAL  = 4'd6,
    PART_ON_QUIESCE  = 4'd7,
    PART_ON_CLAMP    = 4'd8,
    PART_ON_OPEN     = 4'd9,
    PART_ON_WAIT     = 4'd10,
    PART_ON_RESET    = 4'd11,
    PART_ON_UNCLAMP  = 4'd12,
    PART_ON_RELEASE  = 4'd13,
    PART_SPENT       = 4'd14,
    PART_DEAD        = 4'd15
  } part_state_e;

  part_state_e state_r;
  part_state_e state_nxt;
  logic dead_reported_r;
  logic dead_reported_nxt;
  logic quiesce_done;
  logic quiesce_expired;
  logic ack_lost;
  logic lost_nxt;
  logic timeout_nxt;
  logic clamp_r;
  logic rst_req_r;
  logic open_r;
  logic lost_r;
  logic timeout_r;

  assign ack_lost = !i_quiesce_ack;

  // window sequencing
  always_comb begin
    state_nxt = state_r;
    lost_nxt = 1'b0;
    timeout_nxt = 1'b0;
    dead_reported_nxt = dead_reported_r;
    case (state_r)

      // off-line opening
      PART_HELD: begin
        if (i_release) begin
          state_nxt = PART_FUNCTIONAL;
        end else if (i_window_request && !i_session_online && !i_close) begin
          state_nxt = PART_OFF_CLAMP;
        end
      end
      PART_OFF_CLAMP:   state_nxt = PART_OFF_RELEASE;
      PART_OFF_RELEASE: state_nxt = PART_OFF_OPEN;
      PART_OFF_OPEN: begin
        if (i_close) begin
          state_nxt = PART_OFF_WAIT;
        end
      end

      // off-line closing
      PART_OFF_WAIT: begin
        if (!i_partition_busy) begin
          state_nxt = i_capture_stuck ? PART_DEAD : PART_OFF_RESET;
        end
      end
      PART_OFF_RESET: state_nxt = PART_HELD;

      // on-line opening
      PART_FUNCTIONAL: begin
        if (ONLINE_EN && i_window_request && i_session_online && !i_close) begin
          state_nxt = PART_ON_QUIESCE;
        end
      end
      PART_ON_QUIESCE: begin
        if (i_close) begin
          state_nxt = PART_FUNCTIONAL;
        end else if (quiesce_done) begin
          state_nxt = PART_ON_CLAMP;
        end else if (quiesce_expired) begin
          state_nxt   = PART_SPENT;
          timeout_nxt = 1'b1;
        end
      end
      PART_ON_CLAMP: begin
        if (ack_lost) begin
          state_nxt = PART_ON_WAIT;
          lost_nxt  = 1'b1;
        end else if (i_close) begin
          state_nxt = PART_ON_WAIT;
        end else begin
          state_nxt = PART_ON_OPEN;
        end
      end
      PART_ON_OPEN: begin
        if (ack_lost) begin
          state_nxt = PART_ON_WAIT;
          lost_nxt  = 1'b1;
        end else if (i_close) begin
          state_nxt = PART_ON_WAIT;
        end
      end

      // on-line closing
      PART_ON_WAIT: begin
        if (!i_partition_busy) begin
          state_nxt = i_capture_stuck ? PART_DEAD : PART_ON_RESET;
        end
      end
      PART_ON_RESET:   state_nxt = PART_ON_UNCLAMP;
      PART_ON_UNCLAMP: state_nxt = PART_ON_RELEASE;
      PART_ON_RELEASE: state_nxt = PART_SPENT;

      // no second window in the same session
      PART_SPENT: begin
        if (i_close) begin
          state_nxt = PART_FUNCTIONAL;
        end
      end

      // a stuck capture leaves scan state behind, so the partition stays in reset with clamps
      // on. an on-line request for it is answered as a quiesce timeout so the session can end.
      PART_DEAD: begin
        if (i_close) begin
          dead_reported_nxt = 1'b0;
        end else if (ONLINE_EN && i_window_request && i_session_online && !dead_reported_r) begin
          dead_reported_nxt = 1'b1;
          timeout_nxt = 1'b1;
        end
      end
      default: state_nxt = PART_DEAD;
    endcase
  end

  assign o_closed = (state_r == PART_HELD) || (state_r == PART_FUNCTIONAL) ||
                    (state_r == PART_SPENT) || (state_r == PART_DEAD);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= PART_HELD;
      dead_reported_r <= 1'b0;
      clamp_r <= 1'b0;
      rst_req_r <= 1'b1;
      open_r <= 1'b0;
      lost_r <= 1'b0;
      timeout_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      dead_reported_r <= dead_reported_nxt;
      clamp_r <= (state_nxt == PART_OFF_CLAMP) || (state_nxt == PART_OFF_RELEASE) ||
          (state_nxt == PART_OFF_OPEN) || (state_nxt == PART_OFF_WAIT) ||
          (state_nxt == PART_OFF_RESET) || (state_nxt == PART_ON_CLAMP) ||
          (state_nxt == PART_ON_OPEN) || (state_nxt == PART_ON_WAIT) ||
          (state_nxt == PART_ON_RESET) || (state_nxt == PART_DEAD);
      rst_req_r <= (state_nxt == PART_HELD) || (state_nxt == PART_OFF_CLAMP) ||
          (state_nxt == PART_OFF_RESET) || (state_nxt == PART_ON_RESET) ||
          (state_nxt == PART_ON_UNCLAMP) || (state_nxt == PART_DEAD);
      open_r <= (state_nxt == PART_OFF_OPEN) || (state_nxt == PART_ON_OPEN);
      lost_r <= lost_nxt;
      timeout_r <= timeout_nxt;
    end
  end

  assign o_clamp = clamp_r;
  assign o_part_rst_req = rst_req_r;
  assign o_window_open = open_r;
  assign o_quiesce_lost = lost_r;
  assign o_quiesce_timeout = timeout_r;

  // quiesce request, debounce and timeout
  if (ONLINE_EN) begin : g_quiesce
    logic quiesce_req_r;
    logic quiesce_req_nxt;
    logic [DEBOUNCE_W-1:0] debounce_r;
    logic [DEBOUNCE_W-1:0] debounce_nxt;
    logic [QUIESCE_TIMER_W-1:0] timer_r;
    logic [QUIESCE_TIMER_W-1:0] timer_nxt;

    // the count restarts on every low acknowledge, a bound of 0 or 1 takes the first high cycle
    assign quiesce_done = i_quiesce_ack && (debounce_r[DEBOUNCE_W-1:1] == '0);
    assign quiesce_expired = timer_r == '0;

    always_comb begin
      debounce_nxt = i_quiesce_debounce;
      timer_nxt = {i_quiesce_timeout, UNIT_W'(0)};
      if (state_r == PART_ON_QUIESCE) begin
        timer_nxt = quiesce_expired ? timer_r : timer_r - QUIESCE_TIMER_W'(1'b1);
        if (i_quiesce_ack && !quiesce_done) begin
          debounce_nxt = debounce_r - DEBOUNCE_W'(1);
        end
      end
    end

    // held through the close sequence and kept on a dead partition
    assign quiesce_req_nxt = (state_nxt == PART_ON_QUIESCE) || (state_nxt == PART_ON_CLAMP) ||
        (state_nxt == PART_ON_OPEN) || (state_nxt == PART_ON_WAIT) ||
        (state_nxt == PART_ON_RESET) || (state_nxt == PART_ON_UNCLAMP) ||
        (state_nxt == PART_ON_RELEASE) || ((state_nxt == PART_DEAD) && quiesce_req_r);

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        quiesce_req_r <= 1'b0;
        debounce_r <= '0;
        timer_r <= '0;
      end else begin
        quiesce_req_r <= quiesce_req_nxt;
        debounce_r <= debounce_nxt;
        timer_r <= timer_nxt;
      end
    end

    assign o_quiesce_req = quiesce_req_r;
  end else begin : g_no_quiesce
    logic unused_quiesce;
    assign unused_quiesce = ^{i_quiesce_debounce, i_quiesce_timeout, i_quiesce_ack};
    assign quiesce_done = 1'b0;
    assign quiesce_expired = 1'b0;
    assign o_quiesce_req = 1'b0;
  end

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // isolation order
  assert property (o_window_open |-> o_clamp);
  assert property ($fell(o_clamp) |-> o_part_rst_req);
  assert property ($rose(o_clamp) |-> o_part_rst_req || o_quiesce_req);
  assert property ($fell(o_part_rst_req) && o_clamp |-> $past(o_clamp));
  assert property (o_quiesce_lost |=> !o_quiesce_lost);
  assert property (o_quiesce_timeout |=> !o_quiesce_timeout);
  assert property (!(o_quiesce_lost && o_quiesce_timeout));

  // on-line windows only while quiesced, and the partition leaves test through reset
  assert property ((state_r == PART_ON_OPEN) |-> o_quiesce_req && o_clamp && !o_part_rst_req);
  assert property ($fell(o_quiesce_req) && $past(i_rst_n) |-> !o_clamp && !o_part_rst_req);
  assert property ((state_r == PART_HELD) && i_window_request |-> !i_session_online);
`endif

endmodule
