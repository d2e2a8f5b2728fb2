module mbst_resp #(
    parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS,
    parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // slots and sequencers
    input logic [NUM_PARTITIONS-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    input logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] i_scan_out,
    input logic [NUM_PARTITIONS-1:0] i_absorb,
    input logic [NUM_PARTITIONS-1:0] i_response_end,
    input logic [NUM_PARTITIONS-1:0] i_channel_stop,
    input logic [NUM_PARTITIONS-1:0] i_launch_sample,
    input logic [NUM_PARTITIONS-1:0] i_launch_absorb,
    output logic [NUM_PARTITIONS-1:0] o_resp_fail,
    output logic [NUM_PARTITIONS-1:0] o_resp_pass,
    output mbst_pkg::lbist_detail_t [NUM_PARTITIONS-1:0] o_resp_result,

    // raw words for the dump
    input logic [mbst_pkg::PART_W-1:0] i_raw_select,
    output logic [NUM_PARTITIONS-1:0] o_raw_valid,
    output logic [NUM_CHAINS-1:0] o_raw_word,

    // boot loads
    input logic i_sig_write,
    input logic [mbst_pkg::SIG_ADDR_W-1:0] i_sig_write_addr,
    input logic [mbst_pkg::MISR_W-1:0] i_sig_write_data,
    input logic i_xmask_write,
    input logic [mbst_pkg::PART_W-1:0] i_xmask_write_partition,
    input logic [NUM_CHAINS-1:0] i_xmask_write_data,
    input logic i_range_write,
    input logic [mbst_pkg::RANGE_IDX_W-1:0] i_range_write_index,
    input mbst_pkg::range_entry_t i_range_write_data
);

  import mbst_pkg::*;

  // mask tables
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] xmask_r;
  range_entry_t [RANGE_ENTRIES-1:0] range_r;
  logic [RANGE_ENTRIES-1:0][NUM_CHAINS-1:0] range_chains;

  // signature read port
  logic [NUM_PARTITIONS-1:0] sig_request;
  logic [NUM_PARTITIONS-1:0] sig_first;
  logic [NUM_PARTITIONS-1:0] sig_candidates;
  logic [NUM_PARTITIONS-1:0][SIG_ADDR_W-1:0] sig_addr;
  logic [NUM_PARTITIONS-1:0] sig_higher;
  logic [NUM_PARTITIONS-1:0] sig_pick;
  logic [NUM_PARTITIONS-1:0] sig_grant;
  logic [SIG_ADDR_W-1:0] grant_addr;
  logic [NUM_PARTITIONS-2:0] last_grant_r;
  logic [NUM_PARTITIONS-1:0] read_owner_r;
  logic [NUM_PARTITIONS-1:0] sig_return_r;
  logic ram_en_r;
  logic ram_we_r;
  logic [SIG_ADDR_W-1:0] ram_addr_r;
  logic [MISR_W-1:0] ram_wdata_r;
  logic [MISR_W-1:0] ram_rdata;
  logic [PATTERN_W-1:0] total_patterns;
  logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] raw_words;
  logic unused_start;

  assign unused_start = ^{i_start.entry, i_start.run, i_start.online, i_start.desc.common};

  if (NUM_PARTITIONS < 2) begin : g_partition_check
    $error("mbst_resp: NUM_PARTITIONS must be at least 2");
  end
  if (NUM_CHAINS % 2 != 0 || NUM_CHAINS > 2 * COMPACT_W || COMPACT_W > MISR_W) begin : g_chain_check
    $error("mbst_resp: NUM_CHAINS must be even and fit the compactor");
  end

  assign total_patterns = lbist_total_patterns(i_start.desc);

  // x-mask per partition
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      xmask_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (i_xmask_write && (32'(i_xmask_write_partition) == p)) begin
          xmask_r[p] <= i_xmask_write_data;
        end
      end
    end
  end

  // range mask table
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      range_r <= '0;
    end else if (i_range_write) begin
      range_r[i_range_write_index] <= i_range_write_data;
    end
  end

  always_comb begin
    for (int e = 0; e < RANGE_ENTRIES; e++) begin
      range_chains[e] = '0;
      for (int c = 0; c < NUM_CHAINS; c++) begin
        range_chains[e][c] = 32'(range_r[e].chain) == c;
      end
    end
  end

  // round-robin read grant, writes from boot take the port
  // The first signature of a run goes ahead of the others, so a run whose only interval ends
  // within a few patterns never waits for a full round of the other channels.
  always_comb begin
    sig_candidates = (|(sig_request & sig_first)) ? sig_request & sig_first : sig_request;
    sig_higher = sig_candidates & ~({last_grant_r, 1'b0} - 1'b1);
    sig_pick = (|sig_higher) ? sig_higher : sig_candidates;
    sig_grant = i_sig_write ? '0 : sig_pick & (~sig_pick + 1'b1);
  end

  always_comb begin
    grant_addr = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      grant_addr = grant_addr | (sig_addr[p] & {SIG_ADDR_W{sig_grant[p]}});
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      last_grant_r <= '0;
      read_owner_r <= '0;
      sig_return_r <= '0;
      ram_en_r <= 1'b0;
      ram_we_r <= 1'b0;
    end else begin
      // a grant of the top channel clears the pointer, so the search starts at channel 0
      if (|sig_grant) begin
        last_grant_r <= sig_grant[NUM_PARTITIONS-2:0];
      end
      read_owner_r <= sig_grant;
      sig_return_r <= read_owner_r;
      ram_en_r <= i_sig_write || (|sig_grant);
      ram_we_r <= i_sig_write;
    end
  end

  always_ff @(posedge i_clk) begin
    ram_addr_r  <= i_sig_write ? i_sig_write_addr : grant_addr;
    ram_wdata_r <= i_sig_write_data;
  end

  mbst_ram_1p #(
      .WIDTH(MISR_W),
      .DEPTH(SIG_DEPTH)
  ) u_signatures (
      .i_clk(i_clk),
      .i_en(ram_en_r),
      .i_we(ram_we_r),
      .i_addr(ram_addr_r),
      .i_wdata(ram_wdata_r),
      .o_rdata(ram_rdata)
  );

  // response channels
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_channel
    mbst_resp_channel #(
        .NUM_CHAINS(NUM_CHAINS),
        .PARTITION (p)
    ) u_channel (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start_valid(i_start_valid[p]),
        .i_test(i_start.desc.fields.lbist),
        .i_total_patterns(total_patterns),
        .i_scan_out(i_scan_out[p]),
        .i_absorb(i_absorb[p]),
        .i_response_end(i_response_end[p]),
        .i_channel_stop(i_channel_stop[p]),
        .i_launch_sample(i_launch_sample[p]),
        .i_launch_absorb(i_launch_absorb[p]),
        .i_xmask(xmask_r[p]),
        .i_range_table(range_r),
        .i_range_chains(range_chains),
        .o_sig_request(sig_request[p]),
        .o_sig_first(sig_first[p]),
        .o_sig_addr(sig_addr[p]),
        .i_sig_grant(sig_grant[p]),
        .i_sig_return(sig_return_r[p]),
        .i_sig_data(ram_rdata),
        .o_resp_fail(o_resp_fail[p]),
        .o_resp_pass(o_resp_pass[p]),
        .o_resp_result(o_resp_result[p]),
        .o_raw_valid(o_raw_valid[p]),
        .o_raw_word(raw_words[p])
    );
  end

  // raw word of the dumping channel
  assign o_raw_word = raw_words[i_raw_select];

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // signature port
  assert property ($onehot0(sig_grant));
  assert property ($onehot0(sig_return_r));
  assert property (i_sig_write |-> sig_grant == '0);
  assert property (ram_we_r |-> ram_en_r);
  assert property ($onehot0(i_start_valid));
  assert property (|(sig_request & sig_first) && !i_sig_write |-> |(sig_grant & sig_first));
`endif

endmodule
