module mbst_formal_part
  import mbst_pkg::*;
#(
    parameter int PARTITIONS = 2,
    parameter bit ONLINE_EN = 1'b1,
    parameter int GLOBAL_RESET_CYCLES = 4
) (
    input logic                     i_clk,
    input logic                     i_rst_n,
    input config_t                  i_config,
    input logic                     i_session_online,
    input logic    [PARTITIONS-1:0] i_window_request,
    input logic    [PARTITIONS-1:0] i_partition_busy,
    input logic    [PARTITIONS-1:0] i_capture_stuck,
    input logic                     i_session_end,
    input logic    [PARTITIONS-1:0] i_partition_failed,
    input logic    [PARTITIONS-1:0] i_partition_tested,
    input logic    [PARTITIONS-1:0] i_quiesce_ack
);

  localparam int HELD_W = 17;
  localparam logic [HELD_W-1:0] HELD_MAX = '1;

  logic       [PARTITIONS-1:0] window_open;
  logic                        release_done;
  logic       [PARTITIONS-1:0] quiesce_req;
  logic       [PARTITIONS-1:0] clamp;
  logic       [PARTITIONS-1:0] part_rst_req;
  logic                        global_rst_req;
  logic       [PARTITIONS-1:0] quiesce_lost;
  logic       [PARTITIONS-1:0] quiesce_timeout;
  fault_vec_t                  fault_events;

  mbst_part #(
      .NUM_PARTITIONS     (PARTITIONS),
      .ONLINE_EN          (ONLINE_EN),
      .GLOBAL_RESET_CYCLES(GLOBAL_RESET_CYCLES)
  ) u_dut (
      .i_clk             (i_clk),
      .i_rst_n           (i_rst_n),
      .i_config          (i_config),
      .i_session_online  (i_session_online),
      .i_window_request  (i_window_request),
      .o_window_open     (window_open),
      .i_partition_busy  (i_partition_busy),
      .i_capture_stuck   (i_capture_stuck),
      .i_session_end     (i_session_end),
      .i_partition_failed(i_partition_failed),
      .i_partition_tested(i_partition_tested),
      .o_release_done    (release_done),
      .i_quiesce_ack     (i_quiesce_ack),
      .o_quiesce_req     (quiesce_req),
      .o_clamp           (clamp),
      .o_part_rst_req    (part_rst_req),
      .o_global_rst_req  (global_rst_req),
      .o_quiesce_lost    (quiesce_lost),
      .o_quiesce_timeout (quiesce_timeout),
      .o_fault_events    (fault_events)
  );

  // outputs the properties do not use
  logic unused_outputs;

  assign unused_outputs = ^{global_rst_req, quiesce_lost, quiesce_timeout, fault_events};

  // acknowledge as the controller sees it, and how long it has been high
  // held_r counts the consecutive cycles, up to the last one, in which the
  // acknowledge came out of the two-flop synchronizer high.
  logic [    HELD_W-1:0]             debounce;
  logic                              checking_r;
  logic [PARTITIONS-1:0]             ack_stage_r;
  logic [PARTITIONS-1:0]             ack_sync_r;
  logic [PARTITIONS-1:0][HELD_W-1:0] held_r;

  assign debounce = i_config.quiesce_debounce == '0 ? HELD_W'(1) :
      HELD_W'(i_config.quiesce_debounce);

  // exposed_r is set by a cycle with the clamps on and the reset released,
  // and cleared by a cycle with the reset asserted
  logic [PARTITIONS-1:0] exposed_r;
  logic [PARTITIONS-1:0] clamp_r;
  logic [PARTITIONS-1:0] rst_req_r;
  logic [PARTITIONS-1:0] quiesce_req_r;
  logic [PARTITIONS-1:0] online_open;
  logic [PARTITIONS-1:0] open_debounced;
  logic [PARTITIONS-1:0] unclamp_bad;
  logic [PARTITIONS-1:0] quiesce_drop_bad;

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_partition
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ack_stage_r[p]   <= 1'b0;
        ack_sync_r[p]    <= 1'b0;
        held_r[p]        <= '0;
        exposed_r[p]     <= 1'b0;
        clamp_r[p]       <= 1'b0;
        rst_req_r[p]     <= 1'b1;
        quiesce_req_r[p] <= 1'b0;
      end else begin
        ack_stage_r[p] <= i_quiesce_ack[p];
        ack_sync_r[p] <= ack_stage_r[p];
        exposed_r[p] <= (exposed_r[p] || (clamp[p] && !part_rst_req[p])) && !part_rst_req[p];
        clamp_r[p] <= clamp[p];
        rst_req_r[p] <= part_rst_req[p];
        quiesce_req_r[p] <= quiesce_req[p];
        if (!ack_sync_r[p]) begin
          held_r[p] <= '0;
        end else if (held_r[p] != HELD_MAX) begin
          held_r[p] <= held_r[p] + HELD_W'(1);
        end
      end
    end

    assign online_open[p] = window_open[p] && quiesce_req[p];
    assign open_debounced[p] = clamp[p] && !part_rst_req[p] && held_r[p] > debounce;
    assign unclamp_bad[p] = !clamp[p] && clamp_r[p] && !(part_rst_req[p] && rst_req_r[p]);
    assign quiesce_drop_bad[p] = !quiesce_req[p] && quiesce_req_r[p] &&
        (clamp[p] || clamp_r[p] || exposed_r[p]);
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
    end else begin
      checking_r <= 1'b1;
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // an on-line window only behind a debounced acknowledge and the clamps
      online_window_quiesced : assert (!(|(online_open & ~open_debounced)));
      window_clamped : assert (!(|(window_open & ~(clamp & ~part_rst_req))));

      // leaving test, reset first, then the clamps, then the quiesce request
      unclamp_in_reset : assert (!(|unclamp_bad));
      quiesce_drop_after_reset : assert (!(|quiesce_drop_bad));

      // every window is closed when the session hand-off ends
      closed_at_release : assert (!(release_done && |window_open));
    end
  end

`ifdef FORMAL
  logic    initial_r = 1'b1;
  config_t config_r;
  logic    closing_r;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
    config_r  <= i_config;
    if (!i_rst_n || release_done) begin
      closing_r <= 1'b0;
    end else if (i_session_end) begin
      closing_r <= 1'b1;
    end
  end

  // environment
  // Reset comes first. The quiesce settings stay fixed, as they can only be
  // written between sessions and each window starts from them again. The
  // scheduler drops its window requests with the session end and raises none
  // until the hand-off is done.
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end else begin
      assume (i_config.quiesce_debounce == config_r.quiesce_debounce);
      assume (i_config.quiesce_timeout == config_r.quiesce_timeout);
    end
    if (i_rst_n && (closing_r || i_session_end)) begin
      assume (i_window_request == '0);
    end
  end

  // induction helpers, the session phase and the channel states
  logic [2:0] phase;
  logic       hand_off;

  assign phase = u_dut.phase_r;
  assign hand_off = phase == 3'd2 || phase == 3'd3 || phase == 3'd4;

  always_comb begin
    if (checking_r && i_rst_n) begin
      closing_phase : assert (phase == 3'd0 || closing_r);
      done_phase : assert (release_done == (phase == 3'd4));
      if (hand_off) begin
        all_closed : assert (&u_dut.closed);
      end
    end
  end

  for (genvar p = 0; p < PARTITIONS; p++) begin : g_helpers
    logic [ 3:0] state;
    logic [15:0] debounce_count;

    assign state = u_dut.g_partition[p].u_channel.state_r;

    if (ONLINE_EN) begin : g_online
      assign debounce_count = u_dut.g_partition[p].u_channel.g_quiesce.debounce_r;
    end else begin : g_offline
      assign debounce_count = '0;
    end

    always_comb begin
      if (checking_r && i_rst_n) begin
        sync_stages : assert (u_dut.quiesce_ack_sync[p] == (ONLINE_EN && ack_sync_r[p]));
        reset_state :
        assert (part_rst_req[p] == (state == 4'd0 || state == 4'd1 || state == 4'd5 ||
                                    state == 4'd11 || state == 4'd12 || state == 4'd15));
        clamp_state :
        assert (clamp[p] == (state == 4'd1 || state == 4'd2 || state == 4'd3 ||
                             state == 4'd4 || state == 4'd5 || state == 4'd8 ||
                             state == 4'd9 || state == 4'd10 || state == 4'd11 ||
                             state == 4'd15));
        open_state : assert (window_open[p] == (state == 4'd3 || state == 4'd9));
        if (state != 4'd15) begin
          quiesce_state : assert (quiesce_req[p] == (state >= 4'd7 && state <= 4'd13));
        end
        if (!ONLINE_EN) begin
          offline_states : assert (state <= 4'd6 || state == 4'd15);
        end
        if (state == 4'd0 || state == 4'd1 || state == 4'd6 || state == 4'd7 ||
            state == 4'd12 || state == 4'd13 || state == 4'd14) begin
          not_exposed : assert (!exposed_r[p]);
        end
        if (state == 4'd1 || state == 4'd12) begin
          reset_held_before : assert (rst_req_r[p]);
        end
        if (state == 4'd0 || state == 4'd6 || state == 4'd7 || state == 4'd13 ||
            state == 4'd14) begin
          unclamped_before : assert (!clamp_r[p] || rst_req_r[p]);
        end
        if (state == 4'd7) begin
          counting_down :
          assert (HELD_W'(debounce_count) <= HELD_W'(i_config.quiesce_debounce) &&
                  HELD_W'(i_config.quiesce_debounce) - HELD_W'(debounce_count) <= held_r[p]);
        end
        if (state == 4'd8) begin
          debounced : assert (held_r[p] >= debounce);
        end
        if (state == 4'd9) begin
          debounced_open : assert (held_r[p] > debounce);
        end
      end
    end
  end

  // reachability
  logic [PARTITIONS-1:0] was_open_r;
  logic                  offline_open_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      was_open_r     <= '0;
      offline_open_r <= 1'b0;
    end else begin
      was_open_r     <= (was_open_r | online_open) & quiesce_req;
      offline_open_r <= offline_open_r || |(window_open & ~quiesce_req);
    end
  end

  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (online_open[0] && i_config.quiesce_debounce == 16'd3);
      cover (!quiesce_req[0] && quiesce_req_r[0] && was_open_r[0]);
      cover (!clamp[1] && clamp_r[1] && !quiesce_req[1]);
      cover (release_done && offline_open_r && clamp == '0);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // windows and the way out of test
  online_window_quiesced_a :
  assert property ((online_open & ~open_debounced) == '0);
  window_clamped_a :
  assert property ((window_open & ~(clamp & ~part_rst_req)) == '0);
  unclamp_in_reset_a :
  assert property (unclamp_bad == '0);
  quiesce_drop_after_reset_a :
  assert property (quiesce_drop_bad == '0);
  closed_at_release_a :
  assert property (release_done |-> window_open == '0);
`endif

endmodule
