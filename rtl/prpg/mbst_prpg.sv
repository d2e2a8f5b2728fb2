module mbst_prpg #(
    parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS,
    parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS,
    parameter int MAX_CHAIN_LENGTH = mbst_pkg::MAX_CHAIN_LENGTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // slots
    input logic [NUM_PARTITIONS-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    input logic [NUM_PARTITIONS-1:0] i_abort,
    output logic [NUM_PARTITIONS-1:0] o_done_valid,
    input logic [NUM_PARTITIONS-1:0] i_done_ready,
    output mbst_pkg::slot_done_t [NUM_PARTITIONS-1:0] o_done,

    // scan partitions
    output logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] o_scan_in,
    output logic [NUM_PARTITIONS-1:0] o_scan_en,
    output logic [NUM_PARTITIONS-1:0] o_shift,

    // response channels
    output logic [NUM_PARTITIONS-1:0] o_absorb,
    output logic [NUM_PARTITIONS-1:0] o_response_end,
    output logic [NUM_PARTITIONS-1:0] o_channel_stop,
    input logic [NUM_PARTITIONS-1:0] i_resp_fail,
    input logic [NUM_PARTITIONS-1:0] i_resp_pass,
    input mbst_pkg::lbist_detail_t [NUM_PARTITIONS-1:0] i_resp_result,

    // capture channels and clock
    output logic [NUM_PARTITIONS-1:0] o_capture_req,
    output logic [NUM_PARTITIONS-1:0][mbst_pkg::PULSE_MASK_W-1:0] o_capture_mask,
    output logic [NUM_PARTITIONS-1:0] o_capture_los,
    output logic [NUM_PARTITIONS-1:0] o_launch_absorb,
    input mbst_pkg::capture_table_t i_capture_table,
    input logic [NUM_PARTITIONS-1:0] i_capture_ack,
    input logic [NUM_PARTITIONS-1:0] i_capture_busy,
    input logic [NUM_PARTITIONS-1:0] i_capture_stuck,
    output logic [NUM_PARTITIONS-1:0] o_at_speed,
    input logic i_clock_ready,

    // seed RAM load from boot
    input logic i_seed_write,
    input logic [mbst_pkg::SEED_ADDR_W-1:0] i_seed_write_addr,
    input logic [mbst_pkg::PRPG_W-1:0] i_seed_write_data
);

  logic unused_start;

  assign unused_start = ^{i_start.entry, i_start.run, i_start.online, i_start.desc.common};
  logic unused_seed;

  assign unused_seed = ^{i_seed_write, i_seed_write_addr, i_seed_write_data};

  if (NUM_CHAINS > mbst_phase_pkg::PHASE_OUTPUTS) begin : g_chain_check
    $error("mbst_prpg: NUM_CHAINS exceeds the phase shifter outputs");
  end

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_channel
    mbst_prpg_channel #(
        .NUM_CHAINS(NUM_CHAINS),
        .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH)
    ) u_channel (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start_valid(i_start_valid[p]),
        .i_test(i_start.desc.fields.lbist),
        .i_capture_table(i_capture_table),
        .i_abort(i_abort[p]),
        .o_done_valid(o_done_valid[p]),
        .i_done_ready(i_done_ready[p]),
        .o_done(o_done[p]),
        .o_scan_in(o_scan_in[p]),
        .o_scan_en(o_scan_en[p]),
        .o_shift(o_shift[p]),
        .o_absorb(o_absorb[p]),
        .o_response_end(o_response_end[p]),
        .o_channel_stop(o_channel_stop[p]),
        .i_resp_fail(i_resp_fail[p]),
        .i_resp_pass(i_resp_pass[p]),
        .i_resp_result(i_resp_result[p]),
        .o_capture_req(o_capture_req[p]),
        .o_capture_mask(o_capture_mask[p]),
        .o_capture_los(o_capture_los[p]),
        .o_launch_absorb(o_launch_absorb[p]),
        .i_capture_ack(i_capture_ack[p]),
        .i_capture_busy(i_capture_busy[p]),
        .i_capture_stuck(i_capture_stuck[p]),
        .o_at_speed(o_at_speed[p]),
        .i_clock_ready(i_clock_ready)
    );
  end

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one start on the shared bus at a time
  assert property ($onehot0(i_start_valid));
`endif

endmodule
