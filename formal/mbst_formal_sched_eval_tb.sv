module mbst_formal_sched_eval_tb
  import mbst_pkg::*;
#(
    parameter int CYCLES = 400000
);

  localparam int DEPTH = 4;
  localparam int PASS_LIMIT = 4;
  localparam int PASS_W = $clog2(PASS_LIMIT + 1);
  localparam int SUM_W = BUDGET_W + 1;

  logic                                          clk;
  logic                                          rst_n;
  logic       [         DEPTH-1:0]               valid;
  test_kind_e [         DEPTH-1:0]               kind;
  logic       [         DEPTH-1:0][  PART_W-1:0] target;
  logic       [         DEPTH-1:0][WEIGHT_W-1:0] weight;
  logic       [         DEPTH-1:0]               at_speed;
  logic       [         DEPTH-1:0]               bad;
  logic       [         DEPTH-1:0][  PASS_W-1:0] pass_count;
  logic       [      BUDGET_W-1:0]               budget;
  logic       [         SUM_W-1:0]               weight_sum;
  logic       [    RQ_LEVEL_W-1:0]               rq_level;
  logic       [    RQ_LEVEL_W-1:0]               reservations;
  logic                                          any_busy;
  logic       [NUM_PARTITIONS-1:0]               partition_running;
  logic                                          engine_free;
  logic                                          osc_busy;
  logic                                          lock_hold;
  logic       [NUM_PARTITIONS-1:0]               window_open;
  logic       [NUM_PARTITIONS-1:0]               target_timed_out;
  logic                                          osc_timed_out;
  logic       [NUM_PARTITIONS-1:0]               capture_stuck;
  logic       [NUM_PARTITIONS-1:0]               quiesce_mark;
  logic       [NUM_PARTITIONS-1:0]               quiesce_loss;

  mbst_formal_sched_eval u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_valid            (valid),
      .i_kind             (kind),
      .i_target           (target),
      .i_weight           (weight),
      .i_at_speed         (at_speed),
      .i_bad              (bad),
      .i_pass_count       (pass_count),
      .i_budget           (budget),
      .i_weight_sum       (weight_sum),
      .i_rq_level         (rq_level),
      .i_reservations     (reservations),
      .i_any_busy         (any_busy),
      .i_partition_running(partition_running),
      .i_engine_free      (engine_free),
      .i_osc_busy         (osc_busy),
      .i_lock_hold        (lock_hold),
      .i_window_open      (window_open),
      .i_target_timed_out (target_timed_out),
      .i_osc_timed_out    (osc_timed_out),
      .i_capture_stuck    (capture_stuck),
      .i_quiesce_mark     (quiesce_mark),
      .i_quiesce_loss     (quiesce_loss)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic logic [NUM_PARTITIONS-1:0] sparse(int one_in);
    logic [NUM_PARTITIONS-1:0] bits;
    for (int partition = 0; partition < NUM_PARTITIONS; partition++) begin
      bits[partition] = $urandom_range(one_in - 1) == 0;
    end
    return bits;
  endfunction

  // stimulus
  // Weights and budget are small so that the budget decides often, and the
  // queue level sits near full so that the reservation decides often. The
  // running weight stays within the budget and the reservations within the
  // queue, as the scheduler keeps them.
  logic counting;
  int   starts;
  int   skips;
  int   stuck_skips;

  initial begin
    counting = 1'b0;
    rst_n = 1'b0;
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    for (int cycle = 0; cycle < CYCLES; cycle++) begin
      int budget_value;
      int level_value;
      @(posedge clk);
      rst_n <= $urandom_range(9999) != 0;
      budget_value = $urandom_range(40);
      budget     <= BUDGET_W'(budget_value);
      weight_sum <= SUM_W'($urandom_range(budget_value));
      for (int position = 0; position < DEPTH; position++) begin
        valid[position]      <= $urandom_range(4) != 0;
        kind[position]       <= test_kind_e'($urandom_range(3));
        target[position]     <= PART_W'($urandom_range(NUM_PARTITIONS - 1));
        weight[position]     <= WEIGHT_W'($urandom_range(24));
        at_speed[position]   <= 1'($urandom_range(1));
        bad[position]        <= $urandom_range(19) == 0;
        pass_count[position] <= PASS_W'($urandom_range(PASS_LIMIT));
      end
      level_value = $urandom_range(RQ_DEPTH, RQ_DEPTH - 8);
      rq_level          <= RQ_LEVEL_W'(level_value);
      reservations      <= RQ_LEVEL_W'($urandom_range(RQ_DEPTH - level_value));
      any_busy          <= 1'($urandom_range(1));
      partition_running <= sparse(4);
      engine_free       <= $urandom_range(3) != 0;
      osc_busy          <= 1'($urandom_range(1));
      lock_hold         <= $urandom_range(7) == 0;
      window_open       <= ~sparse(4);
      target_timed_out  <= sparse(16);
      osc_timed_out     <= $urandom_range(15) == 0;
      capture_stuck     <= sparse(8);
      quiesce_mark      <= sparse(16);
      quiesce_loss      <= sparse(2);
    end
    $display("eligibility: %0d starts and %0d skips reported, %0d of them for a stuck channel",
             starts, skips, stuck_skips);
    if (starts == 0 || skips == 0 || stuck_skips == 0) begin
      $fatal(1, "eligibility: stimulus missed a case");
    end
    $finish;
  end

  // case counts
  logic [DEPTH-1:0] stuck_skip;

  always_comb begin
    for (int position = 0; position < DEPTH; position++) begin
      stuck_skip[position] = u_harness.ready[position] && u_harness.skip[position] &&
          u_harness.skip_cause[position] == CAUSE_CAPTURE_STUCK;
    end
  end

  always_ff @(posedge clk) begin
    if (!counting) begin
      starts <= 0;
      skips <= 0;
      stuck_skips <= 0;
    end else if (rst_n) begin
      starts <= starts + $countones(u_harness.start);
      skips <= skips + $countones(u_harness.ready & u_harness.skip);
      stuck_skips <= stuck_skips + $countones(stuck_skip);
    end
  end

endmodule
