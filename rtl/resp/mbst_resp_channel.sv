module mbst_resp_channel #(
    parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS,
    parameter int PARTITION  = 0
) (
    input logic i_clk,
    input logic i_rst_n,

    // test start and sequencer events
    input logic i_start_valid,
    input mbst_pkg::lbist_fields_t i_test,
    input logic [mbst_pkg::PATTERN_W-1:0] i_total_patterns,
    input logic [NUM_CHAINS-1:0] i_scan_out,
    input logic i_absorb,
    input logic i_response_end,
    input logic i_channel_stop,
    input logic i_launch_sample,
    input logic i_launch_absorb,

    // masks
    input logic [NUM_CHAINS-1:0] i_xmask,
    input mbst_pkg::range_entry_t [mbst_pkg::RANGE_ENTRIES-1:0] i_range_table,
    input logic [mbst_pkg::RANGE_ENTRIES-1:0][NUM_CHAINS-1:0] i_range_chains,

    // signature read port
    output logic o_sig_request,
    output logic o_sig_first,
    output logic [mbst_pkg::SIG_ADDR_W-1:0] o_sig_addr,
    input logic i_sig_grant,
    input logic i_sig_return,
    input logic [mbst_pkg::MISR_W-1:0] i_sig_data,

    // verdict
    output logic o_resp_fail,
    output logic o_resp_pass,
    output mbst_pkg::lbist_detail_t o_resp_result,

    // raw words for the dump
    output logic o_raw_valid,
    output logic [NUM_CHAINS-1:0] o_raw_word
);

  import mbst_pkg::*;

  localparam logic [MISR_W-1:0] MISR_FEEDBACK = 64'h0000_0000_0000_001B;
  localparam int COMPACT_BITS = NUM_CHAINS / 2;
  localparam int INTERVAL_W = PATTERN_W + 1;
  localparam int PRIME_STAGES = 3;
  localparam int SIG_SLOTS = 2;
  localparam int LEGAL_LOG = $clog2(MIN_INTERVAL_SHIFTS);
  localparam int LEGAL_W = CHAIN_LEN_W + MIN_INTERVAL_SHIFTS;

  // run state
  logic active_r;
  logic legal_r;
  logic [PATTERN_W-1:0] responses_left_r;
  logic [INTERVAL_W-1:0] interval_size_r;
  logic [INTERVAL_W-1:0] interval_left_r;
  logic [PATTERN_W-1:0] interval_index_r;
  logic last_response;
  logic [LEGAL_W-1:0] interval_shifts;
  logic interval_end;

  // range mask pipeline
  logic [PATTERN_W-1:0] range_index_r;
  logic [RANGE_ENTRIES-1:0] range_hit;
  logic [RANGE_ENTRIES-1:0] range_hit_r;
  logic [NUM_CHAINS-1:0] mask_next;
  logic [NUM_CHAINS-1:0] mask_next_r;
  logic [NUM_CHAINS-1:0] mask_cur_r;
  logic [PRIME_STAGES-1:0] prime_r;
  logic advance_mask;

  // absorb datapath
  logic launch;
  logic launch_end_r;
  logic response_end;
  logic absorb_r;
  logic end_r;
  logic [NUM_CHAINS-1:0] scan_r;
  logic [NUM_CHAINS-1:0] masked;
  logic [COMPACT_W-1:0] compact;
  logic [MISR_W-1:0] misr_shift;
  logic [MISR_W-1:0] misr_r;

  // interval compare
  logic cmp_pending_r;
  logic cmp_last_r;
  logic [MISR_W-1:0] cmp_misr_r;
  logic compare;
  logic cmp_match;

  // signature prefetch
  logic [1:0] sig_count_r;
  logic sig_inflight_r;
  logic sig_first_r;
  logic sig_discard_r;
  logic [SIG_SLOTS-1:0][MISR_W-1:0] sig_r;
  logic [SIG_ADDR_W-1:0] sig_addr_r;
  logic [INTERVAL_W-1:0] unfetched_r;
  logic sig_consume;
  logic sig_accept;
  logic sig_slot;

  // verdict
  logic fail_r;
  logic pass_r;
  lbist_detail_t result_r;
  logic unused_test;

  assign unused_test = ^{
    i_test.reserved,
    i_test.capture_count,
    i_test.capture_first,
    i_test.at_speed,
    i_test.reserved_capture,
    i_test.seed
  };

  // The launch shift of a launch-on-shift pattern moves out the last word of the previous
  // response. It is sampled like a strobe and ends that response one cycle later, as the
  // sequencer's response end would.
  assign launch = i_launch_sample && i_launch_absorb;
  assign response_end = i_response_end || launch_end_r;

  // pattern range mask, one response ahead
  always_comb begin
    for (int e = 0; e < RANGE_ENTRIES; e++) begin
      range_hit[e] = i_range_table[e].valid &&
                     (32'(i_range_table[e].partition) == PARTITION) &&
                     (i_range_table[e].first_pattern <= range_index_r) &&
                     (range_index_r <= i_range_table[e].last_pattern);
    end
  end

  always_comb begin
    mask_next = '0;
    for (int e = 0; e < RANGE_ENTRIES; e++) begin
      mask_next = mask_next | (i_range_chains[e] & {NUM_CHAINS{range_hit_r[e]}});
    end
  end

  // The mask trails range_index_r by two cycles, so a start primes mask_cur_r with
  // response 0 three cycles later, and each response end then steps to the next one.
  assign advance_mask = prime_r[PRIME_STAGES-1] || (active_r && response_end);

  // x-mask, range mask and compactor
  assign masked = scan_r & ~i_xmask & ~mask_cur_r;

  always_comb begin
    compact = '0;
    for (int i = 0; i < COMPACT_BITS; i++) begin
      compact[i] = masked[2*i] ^ masked[2*i+1];
    end
  end

  assign misr_shift = {misr_r[MISR_W-2:0], 1'b0} ^ (misr_r[MISR_W-1] ? MISR_FEEDBACK : '0);

  // interval bookkeeping
  assign interval_shifts = LEGAL_W'(i_test.chain_length) << i_test.interval_log[LEGAL_LOG-1:0];
  assign last_response = responses_left_r == PATTERN_W'(1);
  assign interval_end = last_response || (interval_left_r == INTERVAL_W'(1));
  assign compare = cmp_pending_r && (sig_count_r != '0);
  assign cmp_match = cmp_misr_r == sig_r[0];

  // signature queue, the current interval's word at the head and the next one behind it
  assign sig_consume = compare && cmp_match && !cmp_last_r;
  assign sig_accept = i_sig_return && !sig_discard_r;
  assign sig_slot = sig_count_r[0] && !sig_consume;

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      active_r <= 1'b0;
      legal_r <= 1'b0;
      responses_left_r <= '0;
      interval_size_r <= '0;
      interval_left_r <= '0;
      interval_index_r <= '0;
      range_index_r <= '0;
      prime_r <= '0;
      launch_end_r <= 1'b0;
      absorb_r <= 1'b0;
      end_r <= 1'b0;
      cmp_pending_r <= 1'b0;
      cmp_last_r <= 1'b0;
      sig_count_r <= '0;
      sig_inflight_r <= 1'b0;
      sig_first_r <= 1'b0;
      sig_discard_r <= 1'b0;
      sig_addr_r <= '0;
      unfetched_r <= '0;
      fail_r <= 1'b0;
      pass_r <= 1'b0;
      result_r <= '0;
    end else begin
      launch_end_r <= active_r && launch && !i_channel_stop;
      absorb_r <= active_r && (i_absorb || launch) && !i_channel_stop;
      end_r <= active_r && response_end && !i_channel_stop;
      prime_r <= {prime_r[PRIME_STAGES-2:0], 1'b0};
      fail_r <= 1'b0;
      pass_r <= 1'b0;

      if (advance_mask) begin
        range_index_r <= range_index_r + 1'b1;
      end

      // signature read port
      if (i_sig_grant) begin
        sig_inflight_r <= 1'b1;
        sig_first_r <= 1'b0;
        sig_addr_r <= sig_addr_r + 1'b1;
        unfetched_r <= (unfetched_r > interval_size_r) ? unfetched_r - interval_size_r : '0;
      end
      if (i_sig_return) begin
        sig_inflight_r <= 1'b0;
        sig_discard_r  <= 1'b0;
      end
      sig_count_r <= sig_count_r - 2'(sig_consume) + 2'(sig_accept);

      // response end and interval end
      if (end_r) begin
        responses_left_r <= responses_left_r - 1'b1;
        interval_left_r  <= interval_end ? interval_size_r : interval_left_r - 1'b1;
      end

      // compare against the prefetched signature
      if (compare) begin
        cmp_pending_r <= 1'b0;
        if (!cmp_match) begin
          fail_r   <= 1'b1;
          result_r <= '{dump: '0, interval: interval_index_r, misr: cmp_misr_r};
          active_r <= 1'b0;
        end else if (cmp_last_r) begin
          pass_r   <= 1'b1;
          result_r <= '{dump: '0, interval: interval_index_r + 1'b1, misr: cmp_misr_r};
          active_r <= 1'b0;
        end else begin
          interval_index_r <= interval_index_r + 1'b1;
        end
      end

      if (end_r && interval_end) begin
        cmp_pending_r <= 1'b1;
        cmp_last_r <= last_response;
      end

      if (i_channel_stop || i_start_valid) begin
        sig_count_r <= '0;
        sig_first_r <= 1'b0;
        cmp_pending_r <= 1'b0;
        fail_r <= 1'b0;
        pass_r <= 1'b0;
        active_r <= 1'b0;
        launch_end_r <= 1'b0;
        absorb_r <= 1'b0;
        end_r <= 1'b0;
      end

      // a read still in flight belongs to the previous run and is dropped
      if (i_start_valid) begin
        active_r <= 1'b1;
        sig_first_r <= 1'b1;
        sig_discard_r <= sig_inflight_r && !i_sig_return;
        legal_r <= (32'(i_test.interval_log) >= LEGAL_LOG) ||
                   (32'(interval_shifts) >= MIN_INTERVAL_SHIFTS);
        responses_left_r <= i_total_patterns;
        interval_size_r <= INTERVAL_W'(1) << i_test.interval_log;
        interval_left_r <= INTERVAL_W'(1) << i_test.interval_log;
        interval_index_r <= '0;
        sig_addr_r <= i_test.sig_base;
        unfetched_r <= INTERVAL_W'(i_total_patterns);
        range_index_r <= '0;
        prime_r <= PRIME_STAGES'(1);
      end
    end
  end

  // datapath
  always_ff @(posedge i_clk) begin
    range_hit_r <= range_hit;
    mask_next_r <= mask_next;

    if (advance_mask) begin
      mask_cur_r <= mask_next_r;
    end

    if (i_absorb || launch) begin
      scan_r <= i_scan_out;
    end

    if (i_start_valid) begin
      misr_r <= '0;
    end else if (absorb_r) begin
      misr_r <= misr_shift ^ MISR_W'(compact);
    end

    if (end_r && interval_end) begin
      cmp_misr_r <= misr_r;
    end

    if (sig_consume) begin
      sig_r[0] <= sig_r[1];
    end
    if (sig_accept) begin
      sig_r[sig_slot] <= i_sig_data;
    end
  end

  assign o_sig_request = active_r && !sig_inflight_r && (sig_count_r != 2'(SIG_SLOTS)) &&
                         (unfetched_r != '0);
  assign o_sig_first = sig_first_r;
  assign o_sig_addr = sig_addr_r;
  assign o_resp_fail = fail_r;
  assign o_resp_pass = pass_r;
  assign o_resp_result = result_r;
  assign o_raw_valid = absorb_r;
  assign o_raw_word = scan_r;

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // start fields within the boot range check
  assert property (i_start_valid |-> !active_r);
  assert property (i_start_valid |-> i_test.patterns != '0);
  assert property (i_start_valid |-> i_total_patterns >= i_test.patterns);
  assert property (i_start_valid |-> 32'(i_total_patterns) <= MAX_PATTERNS);
  assert property (i_start_valid |-> 32'(i_test.interval_log) <= MAX_INTERVAL_LOG);

  // signature port
  assert property (i_sig_grant |-> o_sig_request);
  assert property (i_sig_return |-> sig_inflight_r);
  assert property (32'(sig_count_r) + 32'(sig_inflight_r) <= SIG_SLOTS);

  // In a legal configuration (2^k times the chain length of at least 8) the word of
  // interval i + 2 is fetched during interval i + 1, which is a full one, so no compare
  // ever waits, the partial last interval included.
  assert property (cmp_pending_r && legal_r |-> sig_count_r != '0);
  assert property (end_r && interval_end && legal_r |-> !cmp_pending_r || compare);

  // the range mask for a response settles before its first bit
  assert property (active_r && response_end |-> $past(range_index_r, 2) == range_index_r);
  assert property (active_r && (i_absorb || launch) |-> prime_r == '0);

  // a launch sample is neither a strobe nor next to a response end of the sequencer
  assert property (!(launch && i_absorb));
  assert property (!(launch_end_r && i_response_end));

  // verdicts
  assert property (!(o_resp_fail && o_resp_pass));
  assert property (o_resp_fail || o_resp_pass |-> !active_r);
`endif

endmodule
