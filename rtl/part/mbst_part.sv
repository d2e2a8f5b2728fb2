module mbst_part #(
    parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS,
    parameter bit ONLINE_EN = 1'b1,
    parameter int GLOBAL_RESET_CYCLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,
    input mbst_pkg::config_t i_config,

    // scheduler
    input  logic                      i_session_online,
    input  logic [NUM_PARTITIONS-1:0] i_window_request,
    output logic [NUM_PARTITIONS-1:0] o_window_open,
    input  logic [NUM_PARTITIONS-1:0] i_partition_busy,
    input  logic [NUM_PARTITIONS-1:0] i_capture_stuck,
    input  logic                      i_session_end,
    input  logic [NUM_PARTITIONS-1:0] i_partition_failed,
    input  logic [NUM_PARTITIONS-1:0] i_partition_tested,
    output logic                      o_release_done,

    // partitions
    input  logic [NUM_PARTITIONS-1:0] i_quiesce_ack,
    output logic [NUM_PARTITIONS-1:0] o_quiesce_req,
    output logic [NUM_PARTITIONS-1:0] o_clamp,
    output logic [NUM_PARTITIONS-1:0] o_part_rst_req,
    output logic                      o_global_rst_req,

    // events
    output logic                 [NUM_PARTITIONS-1:0] o_quiesce_lost,
    output logic                 [NUM_PARTITIONS-1:0] o_quiesce_timeout,
    output mbst_pkg::fault_vec_t                      o_fault_events
);

  localparam bit GLOBAL_EN = GLOBAL_RESET_CYCLES > 0;
  localparam int GLOBAL_W = GLOBAL_RESET_CYCLES > 1 ? $clog2(GLOBAL_RESET_CYCLES) : 1;

  typedef enum logic [2:0] {
    SESSION_RUN     = 3'd0,
    SESSION_CLOSE   = 3'd1,
    SESSION_RELEASE = 3'd2,
    SESSION_GLOBAL  = 3'd3,
    SESSION_DONE    = 3'd4
  } session_phase_e;

  // acknowledge synchronizer
  logic [NUM_PARTITIONS-1:0] quiesce_ack_sync;

  if (ONLINE_EN) begin : g_ack_sync
    mbst_sync #(
        .WIDTH(NUM_PARTITIONS),
        .STAGES(2),
        .RESET_VALUE('0)
    ) u_quiesce_ack_sync (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_d(i_quiesce_ack),
        .o_q(quiesce_ack_sync)
    );
  end else begin : g_no_ack_sync
    logic unused_ack;
    assign unused_ack = ^i_quiesce_ack;
    assign quiesce_ack_sync = '0;
  end

  // session end, release and global reset
  session_phase_e phase_r;
  session_phase_e phase_nxt;
  logic online_end_r;
  logic global_needed_r;
  logic [GLOBAL_W-1:0] global_count_r;
  logic [GLOBAL_W-1:0] global_count_nxt;
  logic global_rst_r;
  logic release_done_r;
  logic close;
  logic release_all;
  logic [NUM_PARTITIONS-1:0] closed;
  logic [NUM_PARTITIONS-1:0] policy_reset;

  assign close = phase_r == SESSION_CLOSE;
  assign release_all = phase_r == SESSION_RELEASE;

  always_comb begin
    phase_nxt = phase_r;
    case (phase_r)
      SESSION_RUN: begin
        if (i_session_end) begin
          phase_nxt = SESSION_CLOSE;
        end
      end
      SESSION_CLOSE: begin
        if (&closed) begin
          phase_nxt = online_end_r ? SESSION_DONE : SESSION_RELEASE;
        end
      end
      SESSION_RELEASE: begin
        phase_nxt = (GLOBAL_EN && global_needed_r) ? SESSION_GLOBAL : SESSION_DONE;
      end
      SESSION_GLOBAL: begin
        if (global_count_r == '0) begin
          phase_nxt = SESSION_DONE;
        end
      end
      SESSION_DONE: phase_nxt = SESSION_RUN;
      default: phase_nxt = SESSION_RUN;
    endcase
  end

  always_comb begin
    global_count_nxt = GLOBAL_W'(unsigned'(GLOBAL_RESET_CYCLES - 1));
    if (phase_r == SESSION_GLOBAL) begin
      global_count_nxt = global_count_r - GLOBAL_W'(1'b1);
    end
  end

  // reset policy of the tested partitions
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_policy
    logic [1:0] policy;
    assign policy = i_config.reset_policy[2*p+:2];
    assign policy_reset[p] = i_partition_tested[p] &&
        ((policy == mbst_pkg::POLICY_ALWAYS) ||
         ((policy == mbst_pkg::POLICY_ON_FAIL) && i_partition_failed[p]));
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= SESSION_RUN;
      online_end_r <= 1'b0;
      global_needed_r <= 1'b0;
      global_count_r <= '0;
      global_rst_r <= 1'b0;
      release_done_r <= 1'b0;
    end else begin
      phase_r <= phase_nxt;
      if ((phase_r == SESSION_RUN) && i_session_end) begin
        online_end_r <= ONLINE_EN && i_session_online;
      end
      global_needed_r <= |policy_reset;
      global_count_r <= global_count_nxt;
      global_rst_r <= phase_nxt == SESSION_GLOBAL;
      release_done_r <= phase_nxt == SESSION_DONE;
    end
  end

  assign o_global_rst_req = global_rst_r;
  assign o_release_done   = release_done_r;

  // partition controllers
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_partition
    mbst_part_channel #(
        .ONLINE_EN(ONLINE_EN)
    ) u_channel (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_quiesce_debounce(i_config.quiesce_debounce),
        .i_quiesce_timeout(i_config.quiesce_timeout),
        .i_session_online(i_session_online),
        .i_window_request(i_window_request[p]),
        .i_close(close),
        .i_release(release_all),
        .i_partition_busy(i_partition_busy[p]),
        .i_capture_stuck(i_capture_stuck[p]),
        .o_window_open(o_window_open[p]),
        .o_closed(closed[p]),
        .i_quiesce_ack(quiesce_ack_sync[p]),
        .o_quiesce_req(o_quiesce_req[p]),
        .o_clamp(o_clamp[p]),
        .o_part_rst_req(o_part_rst_req[p]),
        .o_quiesce_lost(o_quiesce_lost[p]),
        .o_quiesce_timeout(o_quiesce_timeout[p])
    );
  end

  // fault events
  always_comb begin
    o_fault_events = '0;
    o_fault_events[mbst_pkg::FAULT_QUIESCE_TIMEOUT] = |o_quiesce_timeout;
    o_fault_events[mbst_pkg::FAULT_QUIESCE_LOSS] = |o_quiesce_lost;
  end

  // configuration fields used elsewhere
  logic unused_config;
  assign unused_config = ^{
    i_config.budget,
    i_config.lock_timeout,
    i_config.clksel_timeout,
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

  // session end hand-off
  assert property (o_release_done |=> !o_release_done);
  assert property (i_session_end |-> phase_r == SESSION_RUN);
  assert property (o_global_rst_req |-> !online_end_r);
  assert property (o_global_rst_req |-> (o_part_rst_req & ~i_capture_stuck) == '0);
  assert property (o_release_done |-> o_window_open == '0);
  if (!ONLINE_EN) begin : g_no_online_check
    assert property (o_quiesce_req == '0);
  end
`endif

endmodule
