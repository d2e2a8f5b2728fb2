module mbst_prpg_channel #(
    parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS,
    parameter int MAX_CHAIN_LENGTH = mbst_pkg::MAX_CHAIN_LENGTH
) (
    input logic i_clk,
    input logic i_rst_n,

    // slot
    input logic i_start_valid,
    input mbst_pkg::lbist_fields_t i_test,
    input mbst_pkg::test_common_t i_common,
    input logic [mbst_pkg::PATTERN_W-1:0] i_total_patterns,
    input mbst_pkg::capture_table_t i_capture_table,
    input logic i_abort,
    output logic o_done_valid,
    input logic i_done_ready,
    output mbst_pkg::slot_done_t o_done,

    // scan partition
    output logic [NUM_CHAINS-1:0] o_scan_in,
    output logic o_scan_en,
    output logic o_shift,

    // response channel
    output logic o_absorb,
    output logic o_response_end,
    output logic o_channel_stop,
    input logic i_resp_fail,
    input logic i_resp_pass,
    input mbst_pkg::lbist_detail_t i_resp_result,

    // capture channel and clock
    output logic o_capture_req,
    output logic [mbst_pkg::PULSE_MASK_W-1:0] o_capture_mask,
    output logic o_capture_los,
    output logic o_launch_absorb,
    input logic i_capture_ack,
    input logic i_capture_busy,
    input logic i_capture_stuck,
    output logic o_at_speed,
    input logic i_clock_ready,

    // dump flow control
    input  logic i_hold,
    output logic o_held,

    // seed read port
    output logic o_seed_request,
    output logic o_seed_first,
    output logic [mbst_pkg::SEED_ADDR_W-1:0] o_seed_addr,
    input logic i_seed_grant,
    input logic i_seed_return,
    input logic [mbst_pkg::PRPG_W-1:0] i_seed_data,
    input logic i_seed_port_held
);

  import mbst_pkg::*;
  import mbst_phase_pkg::*;

  localparam logic [PRPG_W-1:0] PRPG_FEEDBACK = 64'hB000_0000_0000_0001;
  localparam int STROBE_PERIOD = 4;
  localparam int PHASE_W = $clog2(STROBE_PERIOD);
  localparam int SEED_SLOTS = 2;
  localparam int MIN_SHIFTS_LOG = $clog2(MIN_SEED_SHIFTS);

  typedef enum logic [2:0] {
    SEQ_IDLE    = 3'd0,
    SEQ_SHIFT   = 3'd1,
    SEQ_CAPTURE = 3'd2,
    SEQ_VERDICT = 3'd3,
    SEQ_DONE    = 3'd4
  } seq_state_e;

  seq_state_e state_r;
  seq_state_e state_nxt;
  logic [PRPG_W-1:0] prpg_r;
  logic [PRPG_W-1:0] prpg_nxt;
  logic [PRPG_W-1:0] prpg_step;
  logic [NUM_CHAINS-1:0] phase_out;
  logic [NUM_CHAINS-1:0] scan_in_r;
  logic [NUM_CHAINS-1:0] scan_in_nxt;
  logic shift_r;
  logic shift_nxt;
  logic absorb_r;
  logic absorb_nxt;
  logic last_strobe_r;
  logic last_strobe_nxt;
  logic response_end_r;
  logic channel_stop_r;
  logic channel_stop_nxt;
  logic scan_en_r;
  logic scan_en_nxt;
  logic capture_req_r;
  logic capture_req_nxt;
  capture_proc_t [MAX_CAPTURE_USED-1:0] procs_r;
  capture_proc_t [MAX_CAPTURE_USED-1:0] procs_nxt;
  logic [1:0] proc_last_r;
  logic [1:0] proc_last_nxt;
  logic [1:0] proc_index_r;
  logic [1:0] proc_index_nxt;
  capture_proc_t proc_r;
  capture_proc_t proc_nxt;
  logic single_r;
  logic single_nxt;
  logic at_speed_r;
  logic at_speed_nxt;
  logic [PHASE_W-1:0] phase_r;
  logic [PHASE_W-1:0] phase_nxt;
  logic [CHAIN_LEN_W-1:0] chain_length_r;
  logic [CHAIN_LEN_W-1:0] chain_length_nxt;
  logic [CHAIN_LEN_W-1:0] bits_left_r;
  logic [CHAIN_LEN_W-1:0] bits_left_nxt;
  logic [PATTERN_W-1:0] patterns_left_r;
  logic [PATTERN_W-1:0] patterns_left_nxt;
  logic absorb_pass_r;
  logic absorb_pass_nxt;
  logic unload_r;
  logic unload_nxt;
  logic stop_pending_r;
  logic stop_pending_nxt;
  logic done_valid_r;
  logic done_valid_nxt;
  slot_done_t done_r;
  slot_done_t done_nxt;

  // reseeding
  logic [PATTERN_W-1:0] reload_gap_r;
  logic [PATTERN_W-1:0] reload_gap_nxt;
  logic [SEED_COUNT_W-1:0] reloads_left_r;
  logic [SEED_COUNT_W-1:0] reloads_left_nxt;
  logic [SEED_PERIOD_LOG_W-1:0] period_log_r;
  logic [SEED_PERIOD_LOG_W-1:0] period_log_nxt;
  logic seed_wait_r;
  logic seed_wait_nxt;
  logic reload_due;
  logic reload;
  logic seed_pop;
  logic legal_r;
  logic legal_nxt;

  // seed buffer and fetch
  logic seed_active_r;
  logic seed_inflight_r;
  logic seed_first_r;
  logic [SEED_ADDR_W-1:0] seed_addr_r;
  logic [SEED_COUNT_W-1:0] seeds_unfetched_r;
  logic [1:0] seed_count_r;
  logic [SEED_SLOTS-1:0][PRPG_W-1:0] seed_r;
  logic seed_accept;
  logic seed_slot;
  logic seed_ready;
  logic finish;
  logic strobe;
  logic launch;
  logic pattern_begin;
  logic held;
  slot_done_t verdict_fail;
  slot_done_t verdict_pass;
  slot_done_t verdict_aborted;
  slot_done_t verdict_stuck;
  logic unused_test;

  // the response channel reads the signature fields
  assign unused_test = ^{
    i_test.reserved,
    i_test.reserved_capture,
    i_test.sig_base,
    i_test.interval_log,
    i_common.reserved_seed,
    i_common.watchdog,
    i_common.weight,
    i_common.reserved_low,
    i_common.dump,
    i_common.retry,
    i_common.online,
    i_common.offline,
    i_common.target,
    i_common.kind
  };

  // seed rules of the boot range check that the prefetch timing relies on
  function automatic logic seeding_legal(
      input logic [PATTERN_W-1:0] patterns, input logic [CHAIN_LEN_W-1:0] chain_length,
      input logic [SEED_ADDR_W-1:0] seed_base, input logic [SEED_COUNT_W-1:0] seed_count,
      input logic [SEED_PERIOD_LOG_W-1:0] period_log);
    logic [2*MIN_SHIFTS_LOG-1:0] short_product;
    logic [CHAIN_LEN_W+MIN_SHIFTS_LOG-1:0] period_shifts;
    logic first_long;
    logic period_long;
    logic fields_ok;

    short_product = patterns[MIN_SHIFTS_LOG-1:0] * chain_length[MIN_SHIFTS_LOG-1:0];
    first_long = (32'(patterns) >= MIN_SEED_SHIFTS) || (32'(chain_length) >= MIN_SEED_SHIFTS) ||
                 (32'(short_product) >= MIN_SEED_SHIFTS);

    period_shifts = (CHAIN_LEN_W + MIN_SHIFTS_LOG)'(chain_length) << period_log[MIN_SHIFTS_LOG-1:0];
    period_long = (32'(period_log) >= MIN_SHIFTS_LOG) || (32'(period_shifts) >= MIN_SEED_SHIFTS);

    fields_ok = (32'(period_log) <= MAX_SEED_PERIOD_LOG) &&
                (32'(seed_base) + 32'(seed_count) <= SEED_DEPTH);
    return (seed_count == '0) || (first_long && period_long && fields_ok);
  endfunction

  // prpg and phase shifter
  assign prpg_step = {prpg_r[PRPG_W-2:0], 1'b0} ^ (prpg_r[PRPG_W-1] ? PRPG_FEEDBACK : '0);

  for (genvar c = 0; c < NUM_CHAINS; c++) begin : g_phase
    assign phase_out[c] = ^(prpg_r & PHASE_TAPS[c]);
  end

  // completion payloads
  always_comb begin
    verdict_fail = '0;
    verdict_fail.status = DONE_FAIL;
    verdict_fail.cause = CAUSE_MISMATCH;
    verdict_fail.detail = i_resp_result;

    verdict_pass = '0;
    verdict_pass.status = DONE_PASS;
    verdict_pass.cause = CAUSE_NONE;
    verdict_pass.detail = i_resp_result;

    verdict_aborted = '0;
    verdict_aborted.status = DONE_ABORTED;
    verdict_aborted.cause = CAUSE_NONE;

    verdict_stuck = '0;
    verdict_stuck.status = DONE_FAIL;
    verdict_stuck.cause = CAUSE_CAPTURE_TIMEOUT;
  end

  // sequencer
  always_comb begin
    state_nxt = state_r;
    prpg_nxt = prpg_r;
    scan_in_nxt = scan_in_r;
    last_strobe_nxt = 1'b0;
    scan_en_nxt = scan_en_r;
    capture_req_nxt = capture_req_r;
    procs_nxt = procs_r;
    proc_last_nxt = proc_last_r;
    proc_index_nxt = proc_index_r;
    proc_nxt = proc_r;
    single_nxt = single_r;
    at_speed_nxt = at_speed_r;
    phase_nxt = phase_r;
    chain_length_nxt = chain_length_r;
    bits_left_nxt = bits_left_r;
    patterns_left_nxt = patterns_left_r;
    absorb_pass_nxt = absorb_pass_r;
    unload_nxt = unload_r;
    stop_pending_nxt = stop_pending_r;
    done_valid_nxt = done_valid_r;
    done_nxt = done_r;
    reload_gap_nxt = reload_gap_r;
    reloads_left_nxt = reloads_left_r;
    period_log_nxt = period_log_r;
    seed_wait_nxt = seed_wait_r;
    legal_nxt = legal_r && !i_seed_port_held;
    reload = 1'b0;
    seed_pop = 1'b0;
    finish = 1'b0;
    strobe = 1'b0;
    launch = 1'b0;
    pattern_begin = 1'b0;
    held = 1'b0;

    case (state_r)
      SEQ_IDLE: begin
        if (i_start_valid) begin
          prpg_nxt = i_test.seed;
          chain_length_nxt = i_test.chain_length;
          bits_left_nxt = i_test.chain_length;
          patterns_left_nxt = i_total_patterns;
          reload_gap_nxt = i_test.patterns - 1'b1;
          reloads_left_nxt = i_common.seed_count;
          period_log_nxt = i_common.seed_period_log;
          seed_wait_nxt = 1'b0;
          legal_nxt = seeding_legal(
            i_test.patterns,
            i_test.chain_length,
            i_common.seed_base,
            i_common.seed_count,
            i_common.seed_period_log
          );
          single_nxt = i_test.chain_length == CHAIN_LEN_W'(1);
          for (int i = 0; i < MAX_CAPTURE_USED; i++) begin
            procs_nxt[i] = i_capture_table[CAPTURE_IDX_W'(i_test.capture_first+CAPTURE_IDX_W'(i))];
          end
          proc_last_nxt = i_test.capture_count;
          proc_index_nxt = '0;
          proc_nxt = i_capture_table[i_test.capture_first];
          at_speed_nxt = i_test.at_speed;
          absorb_pass_nxt = 1'b0;
          unload_nxt = 1'b0;
          stop_pending_nxt = 1'b0;
          scan_en_nxt = 1'b1;
          done_nxt = '0;
          pattern_begin = 1'b1;
        end
      end

      SEQ_SHIFT: begin
        if (i_resp_fail) begin
          done_nxt = verdict_fail;
          finish   = 1'b1;
        end else if (i_abort) begin
          done_nxt = verdict_aborted;
          finish   = 1'b1;
        end else if (phase_r != '0) begin
          phase_nxt = phase_r - 1'b1;
        end else if (!seed_wait_r && i_hold) begin
          held = 1'b1;
        end else if (!seed_wait_r) begin
          strobe = 1'b1;
          phase_nxt = PHASE_W'(STROBE_PERIOD - 1);
          bits_left_nxt = bits_left_r - 1'b1;
          // the launch, not the last strobe, ends the previous response of a launch-on-shift pattern
          last_strobe_nxt = (bits_left_r == CHAIN_LEN_W'(1)) && (unload_r || !proc_r.los);
          if (bits_left_r == CHAIN_LEN_W'(1)) begin
            state_nxt = unload_r ? SEQ_VERDICT : SEQ_CAPTURE;
          end
        end
      end

      SEQ_CAPTURE: begin
        if (!capture_req_r) begin
          // a launch-on-capture pattern drops scan enable after its last strobe, together with
          // the request, while a launch-on-shift pattern keeps it high through the request
          if (!proc_r.los) begin
            scan_en_nxt = 1'b0;
          end
          if (i_resp_fail) begin
            done_nxt = verdict_fail;
            finish   = 1'b1;
          end else if (i_abort) begin
            done_nxt = verdict_aborted;
            finish   = 1'b1;
          end else if (i_capture_stuck) begin
            done_nxt = verdict_stuck;
            finish   = 1'b1;
          end else if (!i_capture_busy && (!at_speed_r || i_clock_ready) && !seed_wait_r) begin
            // the launch shift of a launch-on-shift request moves a word out, so it waits for the dump
            if (proc_r.los && i_hold) begin
              held = 1'b1;
            end else begin
              capture_req_nxt = 1'b1;
              launch = proc_r.los;
            end
          end
        end else begin
          // a request in flight is held until the channel acknowledges or gives up
          if (i_resp_fail) begin
            done_nxt = verdict_fail;
            stop_pending_nxt = 1'b1;
          end else if (i_abort && !stop_pending_r) begin
            done_nxt = verdict_aborted;
            stop_pending_nxt = 1'b1;
          end

          if (i_capture_ack) begin
            capture_req_nxt   = 1'b0;
            patterns_left_nxt = patterns_left_r - 1'b1;
            if (stop_pending_nxt) begin
              finish = 1'b1;
            end else begin
              scan_en_nxt = 1'b1;
              absorb_pass_nxt = 1'b1;
              unload_nxt = patterns_left_r == PATTERN_W'(1);
              proc_index_nxt = (proc_index_r == proc_last_r) ? '0 : proc_index_r + 1'b1;
              proc_nxt = procs_r[proc_index_nxt];
              pattern_begin = 1'b1;
              if (reload_due) begin
                reload = 1'b1;
                reload_gap_nxt = (PATTERN_W'(1) << period_log_r) - 1'b1;
                reloads_left_nxt = reloads_left_r - 1'b1;
              end else if (reload_gap_r != '0) begin
                reload_gap_nxt = reload_gap_r - 1'b1;
              end
            end
          end else if (i_capture_stuck) begin
            capture_req_nxt = 1'b0;
            if (done_nxt.status != DONE_FAIL) begin
              done_nxt = verdict_stuck;
            end
            finish = 1'b1;
          end
        end
      end

      SEQ_VERDICT: begin
        if (i_resp_fail) begin
          done_nxt = verdict_fail;
          finish   = 1'b1;
        end else if (i_resp_pass) begin
          done_nxt = verdict_pass;
          finish   = 1'b1;
        end else if (i_abort) begin
          done_nxt = verdict_aborted;
          finish   = 1'b1;
        end
      end

      SEQ_DONE: begin
        if (i_done_ready) begin
          done_valid_nxt = 1'b0;
          state_nxt = SEQ_IDLE;
        end
      end

      default: begin
        state_nxt = SEQ_IDLE;
      end
    endcase

    // A launch-on-shift pattern gives one strobe less. Its launch word is the next PRPG word,
    // placed with the request, so it is on the scan inputs a cycle before o_cap_req rises.
    if (pattern_begin) begin
      phase_nxt = '0;
      bits_left_nxt = chain_length_nxt;
      state_nxt = SEQ_SHIFT;
      if (proc_nxt.los && !unload_nxt) begin
        bits_left_nxt = chain_length_nxt - 1'b1;
        if (single_nxt) begin
          state_nxt = SEQ_CAPTURE;
        end
      end
    end

    // The seed replaces the state of the pattern's first shift. A seed that is not in the
    // buffer yet holds that shift, which never happens in a legal configuration.
    if ((reload || seed_wait_r) && seed_ready) begin
      prpg_nxt = seed_r[0];
      seed_pop = 1'b1;
      seed_wait_nxt = 1'b0;
    end else if (reload) begin
      seed_wait_nxt = 1'b1;
    end

    if (strobe || launch) begin
      scan_in_nxt = phase_out;
      prpg_nxt = prpg_step;
    end

    if (finish) begin
      seed_wait_nxt = 1'b0;
      scan_en_nxt = 1'b0;
      at_speed_nxt = 1'b0;
      done_valid_nxt = 1'b1;
      state_nxt = SEQ_DONE;
    end

    shift_nxt = strobe;
    absorb_nxt = strobe && absorb_pass_r;
    channel_stop_nxt = finish;
  end

  assign reload_due = (reload_gap_r == '0) && (reloads_left_r != '0);

  // control state
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= SEQ_IDLE;
      shift_r <= 1'b0;
      absorb_r <= 1'b0;
      last_strobe_r <= 1'b0;
      response_end_r <= 1'b0;
      channel_stop_r <= 1'b0;
      scan_en_r <= 1'b0;
      capture_req_r <= 1'b0;
      procs_r <= '0;
      proc_last_r <= '0;
      proc_index_r <= '0;
      proc_r <= '0;
      single_r <= 1'b0;
      at_speed_r <= 1'b0;
      phase_r <= '0;
      chain_length_r <= '0;
      bits_left_r <= '0;
      patterns_left_r <= '0;
      absorb_pass_r <= 1'b0;
      unload_r <= 1'b0;
      stop_pending_r <= 1'b0;
      done_valid_r <= 1'b0;
      done_r <= '0;
      reload_gap_r <= '0;
      reloads_left_r <= '0;
      period_log_r <= '0;
      seed_wait_r <= 1'b0;
      legal_r <= 1'b0;
    end else begin
      state_r <= state_nxt;
      shift_r <= shift_nxt;
      absorb_r <= absorb_nxt;
      last_strobe_r <= last_strobe_nxt;
      response_end_r <= absorb_r && last_strobe_r;
      channel_stop_r <= channel_stop_nxt;
      scan_en_r <= scan_en_nxt;
      capture_req_r <= capture_req_nxt;
      procs_r <= procs_nxt;
      proc_last_r <= proc_last_nxt;
      proc_index_r <= proc_index_nxt;
      proc_r <= proc_nxt;
      single_r <= single_nxt;
      at_speed_r <= at_speed_nxt;
      phase_r <= phase_nxt;
      chain_length_r <= chain_length_nxt;
      bits_left_r <= bits_left_nxt;
      patterns_left_r <= patterns_left_nxt;
      absorb_pass_r <= absorb_pass_nxt;
      unload_r <= unload_nxt;
      stop_pending_r <= stop_pending_nxt;
      done_valid_r <= done_valid_nxt;
      done_r <= done_nxt;
      reload_gap_r <= reload_gap_nxt;
      reloads_left_r <= reloads_left_nxt;
      period_log_r <= period_log_nxt;
      seed_wait_r <= seed_wait_nxt;
      legal_r <= legal_nxt;
    end
  end

  // seed fetch, one read in flight and up to two seeds held
  assign seed_ready  = seed_count_r != '0;
  assign seed_accept = i_seed_return && seed_active_r;
  assign seed_slot   = seed_count_r[0] && !seed_pop;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      seed_active_r <= 1'b0;
      seed_inflight_r <= 1'b0;
      seed_first_r <= 1'b0;
      seed_addr_r <= '0;
      seeds_unfetched_r <= '0;
      seed_count_r <= '0;
    end else begin
      if (i_seed_grant) begin
        seed_inflight_r <= 1'b1;
        seed_first_r <= 1'b0;
        seed_addr_r <= seed_addr_r + 1'b1;
        seeds_unfetched_r <= seeds_unfetched_r - 1'b1;
      end
      if (i_seed_return) begin
        seed_inflight_r <= 1'b0;
      end
      seed_count_r <= seed_count_r - 2'(seed_pop) + 2'(seed_accept);

      if (finish) begin
        seed_active_r <= 1'b0;
        seed_first_r  <= 1'b0;
        seed_count_r  <= '0;
      end

      if (i_start_valid) begin
        seed_active_r <= 1'b1;
        seed_first_r <= i_common.seed_count != '0;
        seed_addr_r <= i_common.seed_base;
        seeds_unfetched_r <= i_common.seed_count;
        seed_count_r <= '0;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (seed_pop) begin
      seed_r[0] <= seed_r[1];
    end
    if (seed_accept) begin
      seed_r[seed_slot] <= i_seed_data;
    end
  end

  // prpg state and scan-in data
  always_ff @(posedge i_clk) begin
    prpg_r <= prpg_nxt;
    scan_in_r <= scan_in_nxt;
  end

  assign o_scan_in = scan_in_r;
  assign o_scan_en = scan_en_r;
  assign o_shift = shift_r;
  assign o_absorb = absorb_r;
  assign o_response_end = response_end_r;
  assign o_channel_stop = channel_stop_r;
  assign o_capture_req = capture_req_r;
  assign o_capture_mask = capture_req_r ? proc_r.mask : '0;
  assign o_capture_los = capture_req_r && proc_r.los;
  assign o_launch_absorb = capture_req_r && proc_r.los && absorb_pass_r;
  assign o_at_speed = at_speed_r;
  assign o_held = held;
  assign o_done_valid = done_valid_r;
  assign o_done = done_r;
  assign o_seed_request = seed_active_r && !seed_inflight_r && (seeds_unfetched_r != '0) &&
                          (seed_count_r != 2'(SEED_SLOTS));
  assign o_seed_first = seed_first_r;
  assign o_seed_addr = seed_addr_r;

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  // start and completion
  assert property (i_start_valid |-> state_r == SEQ_IDLE);
  assert property (i_start_valid |-> i_test.seed != '0);
  assert property (i_start_valid |-> i_test.patterns != '0);
  assert property (i_start_valid |-> i_test.chain_length != '0);
  assert property (i_start_valid |-> 32'(i_test.chain_length) <= MAX_CHAIN_LENGTH);
  assert property (i_start_valid |->
    32'(i_test.capture_first) + 32'(i_test.capture_count) < CAPTURE_ENTRIES);
  assert property (o_capture_req |-> o_capture_mask != '0);
  assert property (o_capture_req && proc_r.los |-> at_speed_r);
  assert property (o_done_valid && !i_done_ready |=> o_done_valid && $stable(o_done));
  assert property (o_done_valid |-> o_done.status != DONE_SKIPPED);

  // seed fields within the boot range check
  assert property (i_start_valid |-> 32'(i_common.seed_count) <= SEED_DEPTH);
  assert property (i_start_valid && i_common.seed_count != '0 |->
                  32'(i_common.seed_period_log) <= MAX_SEED_PERIOD_LOG);
  assert property (i_start_valid |-> 32'(i_total_patterns) <= MAX_PATTERNS);

  // seed buffer and read port
  assert property (i_seed_grant |-> o_seed_request);
  assert property (i_seed_return |-> seed_inflight_r);

  // A stopped run reaches idle two cycles after its last grant, so its read has returned, or
  // returns unaccepted, by the next start. No read has to be dropped later.
  assert property (i_start_valid |-> !seed_inflight_r || i_seed_return);
  assert property (32'(seed_count_r) + 32'(seed_inflight_r) <= SEED_SLOTS);
  assert property (seed_pop |-> seed_ready && !strobe && !launch);
  assert property (reload |-> !unload_nxt && state_r == SEQ_CAPTURE);
  assert property (seed_wait_r |-> state_r inside {SEQ_SHIFT, SEQ_CAPTURE});

  // in a legal configuration the seed is always in the buffer by its shift
  assert property (reload && legal_r |-> seed_ready);
  assert property (legal_r |-> !seed_wait_r);

  // every seed has been used when the final unload ends
  assert property (state_r == SEQ_VERDICT |-> reloads_left_r == '0 && !seed_wait_r);

  // scan strobes
  assert property (o_shift |=> !o_shift ##1 !o_shift ##1 !o_shift);
  assert property (o_shift |-> o_scan_en);
  assert property (o_absorb |-> o_shift);
  assert property (!o_scan_en |-> !o_shift);

  // scan enable of both launch modes
  assert property (o_capture_req && !o_capture_los |-> !o_scan_en);
  assert property (o_capture_req && o_capture_los |-> o_scan_en);

  // launch word, held from the request to the acknowledge, with no strobe or response end
  assert property ($rose(o_capture_req) && o_capture_los |-> o_scan_in == $past(phase_out));
  assert property (o_capture_req && o_capture_los && $past(o_capture_req) |-> $stable(o_scan_in));
  assert property (o_capture_req && o_capture_los |-> !o_shift && !o_response_end);
  assert property (o_launch_absorb |-> o_capture_req && o_capture_los);

  // capture handshake
  assert property (o_capture_req && !i_capture_ack && !i_capture_stuck |=> o_capture_req);
  assert property (i_capture_ack |-> o_capture_req);
  assert property ($rose(o_capture_req) && at_speed_r |-> $past(i_clock_ready));

  // dump hold
  assert property (o_held |-> i_hold);
  assert property (i_hold |-> !strobe);
  assert property (i_hold && proc_r.los |-> !(capture_req_nxt && !capture_req_r));
  assert property (o_held |-> state_r inside {SEQ_SHIFT, SEQ_CAPTURE} && !finish);

  // a pass arrives only after the final unload, or in the cycle after an abort
  assert property (i_resp_pass |-> state_r inside {SEQ_VERDICT, SEQ_DONE});
`endif

endmodule
