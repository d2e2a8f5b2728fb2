module mbst_sched_eval
  import mbst_pkg::*;
#(
    parameter bit OSC_EN = 1'b1,
    parameter int DEPTH = 4,
    parameter int PASS_LIMIT = 4,
    parameter int SUM_W = BUDGET_W + 1,
    localparam int PASS_W = $clog2(PASS_LIMIT + 1)
) (
    input logic i_clk,
    input logic i_rst_n,

    // candidates
    input logic [DEPTH-1:0] i_valid,
    input test_kind_e [DEPTH-1:0] i_kind,
    input logic [DEPTH-1:0][PART_W-1:0] i_target,
    input logic [DEPTH-1:0][WEIGHT_W-1:0] i_weight,
    input logic [DEPTH-1:0] i_at_speed,
    input logic [DEPTH-1:0] i_bad,
    input logic [DEPTH-1:0][PASS_W-1:0] i_pass_count,

    // budget and reservations
    input logic [BUDGET_W-1:0] i_budget,
    input logic [SUM_W-1:0] i_weight_sum,
    input logic [RQ_LEVEL_W-1:0] i_rq_level,
    input logic [RQ_LEVEL_W-1:0] i_reservations,

    // slot and partition state
    input logic i_any_busy,
    input logic [NUM_PARTITIONS-1:0] i_partition_running,
    input logic i_engine_free,
    input logic i_osc_busy,
    input logic i_lock_hold,
    input logic [NUM_PARTITIONS-1:0] i_window_open,
    input logic [NUM_PARTITIONS-1:0] i_target_timed_out,
    input logic i_osc_timed_out,
    input logic [NUM_PARTITIONS-1:0] i_capture_stuck,
    input logic [NUM_PARTITIONS-1:0] i_quiesce_mark,
    input logic [NUM_PARTITIONS-1:0] i_quiesce_loss,

    // registered verdicts
    output logic [DEPTH-1:0] o_ready,
    output logic [DEPTH-1:0] o_skip,
    output cause_e [DEPTH-1:0] o_skip_cause,
    output logic [NUM_PARTITIONS-1:0] o_window_want
);

  localparam int RESERVE_W = RQ_LEVEL_W + 1;

  logic reservation_free;
  logic [DEPTH-1:0] blocked;
  logic [DEPTH-1:0] ready;
  logic [DEPTH-1:0] skip;
  cause_e [DEPTH-1:0] skip_cause;
  logic [DEPTH-1:0][NUM_PARTITIONS-1:0] want;
  logic [NUM_PARTITIONS-1:0] window_want;

  logic [DEPTH-1:0] ready_r;
  logic reservation_free_r;
  logic [DEPTH-1:0] skip_r;
  cause_e [DEPTH-1:0] skip_cause_r;
  logic [NUM_PARTITIONS-1:0] window_want_r;

  // result reservation
  // The reservation check is registered apart from the candidate verdicts and
  // applied at the output. A free reservation is rare in scan patterns, and
  // folded into every verdict it would hide most of this logic from test.
  assign reservation_free = (RESERVE_W'(i_rq_level) + RESERVE_W'(i_reservations)) <
      RESERVE_W'(RQ_DEPTH);

  // pass-over limit
  // An entry passed over PASS_LIMIT times blocks every younger entry.
  always_comb begin
    blocked = '0;
    for (int position = 1; position < DEPTH; position++) begin
      blocked[position] = blocked[position-1] ||
          (i_valid[position-1] && i_pass_count[position-1] >= PASS_W'(PASS_LIMIT));
    end
  end

  // candidate verdicts
  for (genvar position = 0; position < DEPTH; position++) begin : g_candidate
    logic partition_kind;
    logic osc_kind;
    logic [PART_W-1:0] target;
    logic [SUM_W-1:0] weight_total;
    logic fits_budget;
    logic over_budget;
    logic slot_free;
    logic window_ok;
    logic lock_ok;
    logic timed_out;
    logic stuck;

    assign partition_kind = i_kind[position] == KIND_LBIST || i_kind[position] == KIND_MBIST;
    assign osc_kind = !partition_kind;
    assign target = i_target[position];

    assign weight_total = i_weight_sum + SUM_W'(i_weight[position]);
    assign fits_budget = weight_total <= SUM_W'(i_budget);
    assign over_budget = SUM_W'(i_weight[position]) > SUM_W'(i_budget);

    assign timed_out = partition_kind ? i_target_timed_out[target] : i_osc_timed_out;
    assign stuck = i_kind[position] == KIND_LBIST && i_capture_stuck[target];
    assign window_ok = osc_kind || i_window_open[target];
    assign lock_ok = !(i_kind[position] == KIND_LBIST && i_at_speed[position] && i_lock_hold);

    always_comb begin
      case (i_kind[position])
        KIND_LBIST: slot_free = !i_partition_running[target];
        KIND_MBIST: slot_free = !i_partition_running[target] && i_engine_free;
        default: slot_free = !i_osc_busy;
      endcase
    end

    // skip causes, highest priority first
    always_comb begin
      skip[position] = 1'b1;
      skip_cause[position] = CAUSE_NONE;
      if (i_bad[position]) begin
        skip_cause[position] = CAUSE_NONE;
      end else if (osc_kind && !OSC_EN) begin
        skip_cause[position] = CAUSE_NONE;
      end else if (timed_out) begin
        skip_cause[position] = CAUSE_TARGET_TIMED_OUT;
      end else if (stuck) begin
        skip_cause[position] = CAUSE_CAPTURE_STUCK;
      end else if (partition_kind && i_quiesce_mark[target]) begin
        skip_cause[position] = i_quiesce_loss[target] ? CAUSE_QUIESCE_LOSS : CAUSE_QUIESCE_TIMEOUT;
      end else if (over_budget && !i_any_busy) begin
        skip_cause[position] = CAUSE_OVER_BUDGET;
      end else begin
        skip[position] = 1'b0;
      end
    end

    assign ready[position] = i_valid[position] && !blocked[position] &&
        (skip[position] || (slot_free && window_ok && fits_budget && lock_ok));

    // window requests from candidates that can still start
    always_comb begin
      want[position] = '0;
      if (i_valid[position] && partition_kind && !i_bad[position] && !timed_out && !stuck &&
          !i_quiesce_mark[target] && !over_budget) begin
        want[position][target] = 1'b1;
      end
    end
  end

  always_comb begin
    window_want = '0;
    for (int position = 0; position < DEPTH; position++) begin
      window_want = window_want | want[position];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      ready_r            <= '0;
      reservation_free_r <= 1'b0;
      skip_r             <= '0;
      skip_cause_r       <= '0;
      window_want_r      <= '0;
    end else begin
      ready_r            <= ready;
      reservation_free_r <= reservation_free;
      skip_r             <= skip;
      skip_cause_r       <= skip_cause;
      window_want_r      <= window_want;
    end
  end

  assign o_ready = reservation_free_r ? ready_r : '0;
  assign o_skip = skip_r;
  assign o_skip_cause = skip_cause_r;
  assign o_window_want = window_want_r;

`ifndef SYNTHESIS
  // The simulator can show a clock edge at time zero, before the testbench
  // drives reset, so the checks wait for that first step to pass.
  logic checking;

  assign checking = i_rst_n && $time != 0;

  // reservations never run past the queue
  assert property (@(posedge i_clk) disable iff (!checking)
      (RESERVE_W'(i_rq_level) + RESERVE_W'(i_reservations)) <= RESERVE_W'(RQ_DEPTH));
`endif

endmodule
