module mbst_formal_sched_eval
  import mbst_pkg::*;
#(
    parameter bit OSC_EN = 1'b1,
    parameter int DEPTH = 4,
    parameter int PASS_LIMIT = 4,
    parameter int SUM_W = BUDGET_W + 1,
    localparam int PASS_W = $clog2(PASS_LIMIT + 1)
) (
    input logic                                          i_clk,
    input logic                                          i_rst_n,
    input logic       [         DEPTH-1:0]               i_valid,
    input test_kind_e [         DEPTH-1:0]               i_kind,
    input logic       [         DEPTH-1:0][  PART_W-1:0] i_target,
    input logic       [         DEPTH-1:0][WEIGHT_W-1:0] i_weight,
    input logic       [         DEPTH-1:0]               i_at_speed,
    input logic       [         DEPTH-1:0]               i_bad,
    input logic       [         DEPTH-1:0][  PASS_W-1:0] i_pass_count,
    input logic       [      BUDGET_W-1:0]               i_budget,
    input logic       [         SUM_W-1:0]               i_weight_sum,
    input logic       [    RQ_LEVEL_W-1:0]               i_rq_level,
    input logic       [    RQ_LEVEL_W-1:0]               i_reservations,
    input logic                                          i_any_busy,
    input logic       [NUM_PARTITIONS-1:0]               i_partition_running,
    input logic                                          i_engine_free,
    input logic                                          i_osc_busy,
    input logic                                          i_lock_hold,
    input logic       [NUM_PARTITIONS-1:0]               i_window_open,
    input logic       [NUM_PARTITIONS-1:0]               i_target_timed_out,
    input logic                                          i_osc_timed_out,
    input logic       [NUM_PARTITIONS-1:0]               i_capture_stuck,
    input logic       [NUM_PARTITIONS-1:0]               i_quiesce_mark,
    input logic       [NUM_PARTITIONS-1:0]               i_quiesce_loss
);

  logic   [         DEPTH-1:0] ready;
  logic   [         DEPTH-1:0] skip;
  cause_e [         DEPTH-1:0] skip_cause;
  logic   [NUM_PARTITIONS-1:0] window_want;

  mbst_sched_eval #(
      .OSC_EN    (OSC_EN),
      .DEPTH     (DEPTH),
      .PASS_LIMIT(PASS_LIMIT),
      .SUM_W     (SUM_W)
  ) u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_valid            (i_valid),
      .i_kind             (i_kind),
      .i_target           (i_target),
      .i_weight           (i_weight),
      .i_at_speed         (i_at_speed),
      .i_bad              (i_bad),
      .i_pass_count       (i_pass_count),
      .i_budget           (i_budget),
      .i_weight_sum       (i_weight_sum),
      .i_rq_level         (i_rq_level),
      .i_reservations     (i_reservations),
      .i_any_busy         (i_any_busy),
      .i_partition_running(i_partition_running),
      .i_engine_free      (i_engine_free),
      .i_osc_busy         (i_osc_busy),
      .i_lock_hold        (i_lock_hold),
      .i_window_open      (i_window_open),
      .i_target_timed_out (i_target_timed_out),
      .i_osc_timed_out    (i_osc_timed_out),
      .i_capture_stuck    (i_capture_stuck),
      .i_quiesce_mark     (i_quiesce_mark),
      .i_quiesce_loss     (i_quiesce_loss),
      .o_ready            (ready),
      .o_skip             (skip),
      .o_skip_cause       (skip_cause),
      .o_window_want      (window_want)
  );

  // outputs the properties do not use
  logic unused_outputs;

  assign unused_outputs = ^{skip_cause, window_want};

  // The verdicts are registered, so each is checked against the inputs of
  // the cycle before.
  logic checking_r;
  logic [DEPTH-1:0] valid_r;
  test_kind_e [DEPTH-1:0] kind_r;
  logic [DEPTH-1:0][PART_W-1:0] target_r;
  logic [DEPTH-1:0][WEIGHT_W-1:0] weight_r;
  logic [DEPTH-1:0][PASS_W-1:0] pass_count_r;
  logic [BUDGET_W-1:0] budget_r;
  logic [SUM_W-1:0] weight_sum_r;
  logic [RQ_LEVEL_W-1:0] rq_level_r;
  logic [RQ_LEVEL_W-1:0] reservations_r;
  logic [NUM_PARTITIONS-1:0] partition_running_r;
  logic engine_free_r;
  logic osc_busy_r;
  logic [NUM_PARTITIONS-1:0] window_open_r;
  logic [NUM_PARTITIONS-1:0] capture_stuck_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
    end
    valid_r             <= i_valid;
    kind_r              <= i_kind;
    target_r            <= i_target;
    weight_r            <= i_weight;
    pass_count_r        <= i_pass_count;
    budget_r            <= i_budget;
    weight_sum_r        <= i_weight_sum;
    rq_level_r          <= i_rq_level;
    reservations_r      <= i_reservations;
    partition_running_r <= i_partition_running;
    engine_free_r       <= i_engine_free;
    osc_busy_r          <= i_osc_busy;
    window_open_r       <= i_window_open;
    capture_stuck_r     <= i_capture_stuck;
  end

  // conditions of an eligible start, from the previous inputs
  logic [DEPTH-1:0] start;
  logic [DEPTH-1:0] fits_budget;
  logic [DEPTH-1:0] partition_free;
  logic [DEPTH-1:0] slot_free;
  logic [DEPTH-1:0] window_ok;
  logic [DEPTH-1:0] channel_ok;
  logic [DEPTH-1:0] older_starved;
  logic             reserved;

  assign reserved = 32'(rq_level_r) + 32'(reservations_r) < RQ_DEPTH;

  for (genvar position = 0; position < DEPTH; position++) begin : g_position
    logic partition_kind;

    assign partition_kind = kind_r[position] == KIND_LBIST || kind_r[position] == KIND_MBIST;
    assign start[position] = ready[position] && !skip[position];
    assign fits_budget[position] = 32'(weight_sum_r) + 32'(weight_r[position]) <= 32'(budget_r);
    assign partition_free[position] = !partition_kind || !partition_running_r[target_r[position]];
    assign slot_free[position] = kind_r[position] == KIND_MBIST ? engine_free_r :
        kind_r[position] == KIND_LBIST ? 1'b1 : !osc_busy_r;
    assign window_ok[position] = !partition_kind || window_open_r[target_r[position]];
    assign channel_ok[position] = kind_r[position] != KIND_LBIST ||
        !capture_stuck_r[target_r[position]];

    always_comb begin
      older_starved[position] = 1'b0;
      for (int older = 0; older < position; older++) begin
        if (valid_r[older] && pass_count_r[older] >= PASS_W'(PASS_LIMIT)) begin
          older_starved[position] = 1'b1;
        end
      end
    end
  end

  // immediate properties for the proof
  for (genvar position = 0; position < DEPTH; position++) begin : g_assert
    always_comb begin
      if (checking_r && i_rst_n) begin
        if (start[position]) begin
          // budget, exclusion and slot of an eligible start
          start_fits_budget : assert (fits_budget[position]);
          start_partition_free : assert (partition_free[position]);
          start_slot_free : assert (slot_free[position]);
          start_window_open : assert (window_ok[position]);
          start_not_stuck : assert (channel_ok[position]);
        end
        if (ready[position]) begin
          // every dispatch, skip or start, has a reservation and a valid entry
          ready_reserved : assert (reserved && valid_r[position]);
          ready_fair : assert (!older_starved[position]);
        end
      end
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  // environment: reset first, and the running weight already within the
  // budget, as the scheduler keeps it, so the sum cannot wrap
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    assume (i_weight_sum <= SUM_W'(i_budget));
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (start[0] && weight_sum_r + SUM_W'(weight_r[0]) == SUM_W'(budget_r));
      cover (start[3] && kind_r[3] == KIND_MBIST);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  for (genvar position = 0; position < DEPTH; position++) begin : g_check
    start_fits_budget_a :
    assert property (start[position] |-> fits_budget[position]);
    start_partition_free_a :
    assert property (start[position] |-> partition_free[position]);
    start_slot_free_a :
    assert property (start[position] |-> slot_free[position]);
    start_window_open_a :
    assert property (start[position] |-> window_ok[position]);
    start_not_stuck_a :
    assert property (start[position] |-> channel_ok[position]);
    ready_reserved_a :
    assert property (ready[position] |-> reserved && valid_r[position]);
    ready_fair_a :
    assert property (ready[position] |-> !older_starved[position]);
  end
`endif

endmodule
