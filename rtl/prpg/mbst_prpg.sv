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

    // dump flow control
    input  logic [NUM_PARTITIONS-1:0] i_hold,
    output logic [NUM_PARTITIONS-1:0] o_held,

    // seed RAM load from boot
    input logic i_seed_write,
    input logic [mbst_pkg::SEED_ADDR_W-1:0] i_seed_write_addr,
    input logic [mbst_pkg::PRPG_W-1:0] i_seed_write_data
);

  import mbst_pkg::*;

  // seed read port
  logic [NUM_PARTITIONS-1:0] seed_request;
  logic [NUM_PARTITIONS-1:0] seed_first;
  logic [NUM_PARTITIONS-1:0][SEED_ADDR_W-1:0] seed_addr;
  logic [NUM_PARTITIONS-1:0] seed_candidates;
  logic [NUM_PARTITIONS-1:0] seed_higher;
  logic [NUM_PARTITIONS-1:0] seed_pick;
  logic [NUM_PARTITIONS-1:0] seed_grant;
  logic first_pending;
  logic [SEED_ADDR_W-1:0] grant_addr;
  logic [NUM_PARTITIONS-2:0] last_grant_r;
  logic [NUM_PARTITIONS-1:0] read_owner_r;
  logic [NUM_PARTITIONS-1:0] seed_return_r;
  logic ram_en_r;
  logic ram_we_r;
  logic [SEED_ADDR_W-1:0] ram_addr_r;
  logic [PRPG_W-1:0] ram_wdata_r;
  logic [PRPG_W-1:0] ram_rdata;
  logic [PATTERN_W-1:0] total_patterns;
  logic unused_start;

  assign unused_start = ^{i_start.entry, i_start.run, i_start.online, i_start.desc.common};

  if (NUM_CHAINS > mbst_phase_pkg::PHASE_OUTPUTS) begin : g_chain_check
    $error("mbst_prpg: NUM_CHAINS exceeds the phase shifter outputs");
  end
  if (NUM_PARTITIONS < 2) begin : g_partition_check
    $error("mbst_prpg: NUM_PARTITIONS must be at least 2");
  end

  // one adder for the shared start bus
  assign total_patterns = lbist_total_patterns(i_start.desc);

  // round-robin seed reads, first reads ahead, boot writes take the port
  // The pointer moves only on round-robin grants, so a first read never sends a waiting
  // channel to the back of the round.
  always_comb begin
    first_pending = |(seed_request & seed_first);
    seed_candidates = first_pending ? seed_request & seed_first : seed_request;
    seed_higher = seed_candidates & ~({last_grant_r, 1'b0} - 1'b1);
    seed_pick = (|seed_higher) ? seed_higher : seed_candidates;
    seed_grant = i_seed_write ? '0 : seed_pick & (~seed_pick + 1'b1);
  end

  always_comb begin
    grant_addr = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      grant_addr = grant_addr | (seed_addr[p] & {SEED_ADDR_W{seed_grant[p]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
      read_owner_r <= '0;
      seed_return_r <= '0;
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      if ((|seed_grant) && !first_pending) begin
        last_grant_r <= seed_grant[NUM_PARTITIONS-2:0];
      end
      read_owner_r <= seed_grant;
      seed_return_r <= read_owner_r;
      ram_en_r <= i_seed_write || (|seed_grant);
      ram_we_r <= i_seed_write;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_addr_r  <= i_seed_write ? i_seed_write_addr : grant_addr;
    ram_wdata_r <= i_seed_write_data;
  end

  mbst_ram_1p #(
      .WIDTH(PRPG_W),
      .DEPTH(SEED_DEPTH)
  ) u_seeds (
      .i_clk(i_clk),
      .i_en(ram_en_r),
      .i_we(ram_we_r),
      .i_addr(ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(ram_rdata)
  );

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_channel
    mbst_prpg_channel #(
        .NUM_CHAINS(NUM_CHAINS),
        .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH)
    ) u_channel (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start_valid(i_start_valid[p]),
        .i_test(i_start.desc.fields.lbist),
        .i_common(i_start.desc.common),
        .i_total_patterns(total_patterns),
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
        .i_clock_ready(i_clock_ready),
        .i_hold(i_hold[p]),
        .o_held(o_held[p]),
        .o_seed_request(seed_request[p]),
        .o_seed_first(seed_first[p]),
        .o_seed_addr(seed_addr[p]),
        .i_seed_grant(seed_grant[p]),
        .i_seed_return(seed_return_r[p]),
        .i_seed_data(ram_rdata),
        .i_seed_port_held(i_seed_write)
    );
  end

`ifndef SYNTHESIS
  // Each other channel takes at most one round-robin grant ahead of a waiting read, and first
  // reads come at most one every second cycle, so a read waits fewer than 2 * NUM_PARTITIONS
  // cycles of a free port.
  localparam int SEED_GRANT_BOUND = 2 * NUM_PARTITIONS;

  int unsigned seed_wait_r[NUM_PARTITIONS];

  always_ff @(posedge i_clk) begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (!i_rst_n || !seed_request[p] || seed_grant[p]) begin
        seed_wait_r[p] <= 0;
      end else if (!i_seed_write) begin
        seed_wait_r[p] <= seed_wait_r[p] + 1;
      end
    end
  end

  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // one start on the shared bus at a time
  assert property ($onehot0(i_start_valid));

  // seed port
  assert property ($onehot0(seed_grant));
  assert property ($onehot0(seed_return_r));
  assert property (i_seed_write |-> seed_grant == '0);
  assert property (ram_we_r |-> ram_en_r);
  assert property (first_pending && !i_seed_write |-> |(seed_grant & seed_first));
  assert property ((|seed_request) && !i_seed_write |-> |seed_grant);

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_seed_wait
    assert property (seed_wait_r[p] < SEED_GRANT_BOUND);
  end
`endif

endmodule
