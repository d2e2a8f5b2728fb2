module mbst_top_cover
  import mbst_pkg::*;
#(
    parameter logic [MACRO_CLASS_W-1:0] MACRO_CLASS = MACRO_CLASS_DEFAULT
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_ref_rst_n,
  input logic i_osc_rst_n,
  input logic i_pll_obs_rst_n,
  input logic i_psel,
  input logic o_arvalid,
  input logic o_rready,
  input logic i_rvalid,
  input logic i_fuse_valid,
  input logic o_fuse_prog_valid,
  input logic i_fuse_prog_ready,
  input logic [NUM_GROUPS-1:0] o_mem_en,
  input logic [NUM_PARTITIONS-1:0] o_shift,
  input logic [NUM_PARTITIONS-1:0] o_cap_req,
  input logic [NUM_PARTITIONS-1:0][PULSE_MASK_W-1:0] o_cap_mask,
  input logic [NUM_PARTITIONS-1:0] o_cap_los,
  input logic push_valid,
  input result_record_t push_record,
  input session_state_e session_state,
  input logic [ONLINE_TARGET_W-1:0] session_target,
  input boot_status_t boot_status,
  input logic [NUM_SLOTS-1:0] start_valid,
  input slot_start_t start,
  input logic [NUM_SLOTS-1:0] done_valid,
  input logic [NUM_SLOTS-1:0] done_ready,
  input slot_done_t [NUM_SLOTS-1:0] done
);

  // a range with an SRAM and a position of another class
  function automatic logic mixed_range(input mbist_fields_t fields, input logic [PART_W-1:0] group);
    logic sram;
    logic other;
    sram  = 1'b0;
    other = 1'b0;
    for (int macro = 0; macro < GROUP_MACROS; macro++) begin
      if (macro >= int'(fields.first_macro) && macro <= int'(fields.last_macro)) begin
        if (macro_class_e'(MACRO_CLASS[2*(int'(group)*GROUP_MACROS+macro)+:2]) == MACRO_SRAM) begin
          sram = 1'b1;
        end else begin
          other = 1'b1;
        end
      end
    end
    return sram && other;
  endfunction

  mbist_detail_t mbist_detail;
  logic osc_running_r;
  logic session_busy;
  logic axi_busy;
  logic ref_reset_seen_r;
  logic [NUM_PARTITIONS-1:0] loc_request;
  logic [NUM_PARTITIONS-1:0] los_request;
  logic [NUM_PARTITIONS-1:0] gapped_request;
  logic [NUM_PARTITIONS-1:0] los_open_r;
  logic los_ended;
  logic [NUM_ENGINES-1:0] mixed_repair_r;
  logic [NUM_ENGINES-1:0] mixed_disabled;
  logic [NUM_ENGINES-1:0] mixed_repaired;

  // a zero with ones on both sides
  function automatic logic gapped(logic [PULSE_MASK_W-1:0] mask);
    logic result;
    result = 1'b0;
    for (int i = 1; i < PULSE_MASK_W - 1; i++) begin
      result |= !mask[i] && |(mask & PULSE_MASK_W'((1 << i) - 1)) && |(mask >> (i + 1));
    end
    return result;
  endfunction

  assign mbist_detail = mbist_detail_t'(push_record.detail);
  assign session_busy = session_state == SESSION_OFFLINE || session_state == SESSION_ONLINE;
  assign axi_busy = o_arvalid || (o_rready && i_rvalid);

  // oscillator test in flight, for the counter-domain resets
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      osc_running_r <= 1'b0;
    end else if (start_valid[SLOT_OSC]) begin
      osc_running_r <= 1'b1;
    end else if (done_valid[SLOT_OSC] && done_ready[SLOT_OSC]) begin
      osc_running_r <= 1'b0;
    end
  end

  always_ff @(posedge i_clk) begin
    ref_reset_seen_r <= !i_ref_rst_n;
  end

  // capture requests by launch mode and mask
  always_comb begin
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      loc_request[p] = o_cap_req[p] && !o_cap_los[p];
      los_request[p] = o_cap_req[p] && o_cap_los[p];
      gapped_request[p] = o_cap_req[p] && gapped(o_cap_mask[p]);
    end
  end

  // A run that ends while this is set was stopped during or right after a launch-on-shift
  // request, because a run that goes on shifts again before its record is pushed.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      los_open_r <= '0;
    end else begin
      los_open_r <= (los_open_r | los_request) & ~o_shift;
    end
  end

  assign los_ended = push_valid && push_record.kind == KIND_LBIST && push_record.status != STATUS_SKIPPED
      && los_open_r[push_record.target];

  // repair enabled over a range of mixed classes, per engine
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      mixed_repair_r <= '0;
    end else begin
      for (int engine = 0; engine < NUM_ENGINES; engine++) begin
        if (start_valid[SLOT_ENGINE_BASE+engine]) begin
          mixed_repair_r[engine] <= start.desc.fields.mbist.repair_enable
              && mixed_range(start.desc.fields.mbist, start.desc.common.target);
        end
      end
    end
  end

  always_comb begin
    mbist_detail_t engine_detail;
    for (int engine = 0; engine < NUM_ENGINES; engine++) begin
      engine_detail = mbist_detail_t'(done[SLOT_ENGINE_BASE+engine].detail);
      mixed_disabled[engine] = done_valid[SLOT_ENGINE_BASE+engine]
          && done_ready[SLOT_ENGINE_BASE+engine] && mixed_repair_r[engine]
          && done[SLOT_ENGINE_BASE+engine].status == DONE_FAIL
          && done[SLOT_ENGINE_BASE+engine].cause != CAUSE_CLASS_ELEMENT
          && engine_detail.repair == REPAIR_DISABLED;
      mixed_repaired[engine] = done_valid[SLOT_ENGINE_BASE+engine]
          && done_ready[SLOT_ENGINE_BASE+engine] && mixed_repair_r[engine]
          && engine_detail.repair == REPAIR_REPAIRED;
    end
  end

  // record status by test kind
  cp_lbist_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_LBIST && push_record.status == STATUS_PASS);
  cp_lbist_retried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_LBIST && push_record.status == STATUS_RETRIED);
  cp_lbist_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_LBIST && push_record.status == STATUS_FAIL);
  cp_lbist_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_LBIST && push_record.status == STATUS_TIMEOUT);
  cp_lbist_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_LBIST && push_record.status == STATUS_SKIPPED);
  cp_mbist_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_PASS);
  cp_mbist_retried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_RETRIED);
  cp_mbist_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_FAIL);
  cp_mbist_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_TIMEOUT);
  cp_mbist_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_SKIPPED);
  cp_trim_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && push_record.status == STATUS_PASS);
  cp_trim_retried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && push_record.status == STATUS_RETRIED);
  cp_trim_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && push_record.status == STATUS_FAIL);
  cp_trim_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && push_record.status == STATUS_TIMEOUT);
  cp_trim_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && push_record.status == STATUS_SKIPPED);
  cp_trace_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && push_record.status == STATUS_PASS);
  cp_trace_retried :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && push_record.status == STATUS_RETRIED);
  cp_trace_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && push_record.status == STATUS_FAIL);
  cp_trace_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && push_record.status == STATUS_TIMEOUT);
  cp_trace_skipped :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && push_record.status == STATUS_SKIPPED);

  // second runs
  cp_second_run_pass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.runs == 2'd2 && push_record.status == STATUS_RETRIED);
  cp_second_run_fail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.runs == 2'd2 && push_record.status == STATUS_FAIL);
  cp_second_run_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.runs == 2'd2 && push_record.status == STATUS_TIMEOUT);

  // skip causes
  cp_skip_target_timed_out :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_TARGET_TIMED_OUT);
  cp_skip_over_budget :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_OVER_BUDGET);
  cp_skip_quiesce_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_QUIESCE_TIMEOUT);
  cp_skip_quiesce_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_QUIESCE_LOSS);
  cp_skip_lock_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_LOCK_TIMEOUT);
  cp_skip_capture_stuck :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_SKIPPED && record_cause(push_record) == CAUSE_CAPTURE_STUCK);

  // abort and failure causes
  cp_abort_lock_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_FAIL && record_cause(push_record) == CAUSE_LOCK_LOSS);
  cp_abort_quiesce_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_FAIL && record_cause(push_record) == CAUSE_QUIESCE_LOSS);
  cp_abort_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.status == STATUS_TIMEOUT && record_cause(push_record) == CAUSE_WATCHDOG);
  cp_fail_capture_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && record_cause(push_record) == CAUSE_CAPTURE_TIMEOUT);
  cp_fail_clksel_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && record_cause(push_record) == CAUSE_CLKSEL_TIMEOUT);
  cp_fail_class_element :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && record_cause(push_record) == CAUSE_CLASS_ELEMENT);

  // capture procedures
  cp_capture_loc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |loc_request);
  cp_capture_los :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |los_request);
  cp_capture_gapped_loc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(gapped_request & loc_request));
  cp_capture_gapped_los :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |(gapped_request & los_request));

  // aborts during a launch-on-shift request
  cp_los_abort_lock_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    los_ended && record_cause(push_record) == CAUSE_LOCK_LOSS);
  cp_los_abort_quiesce_loss :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    los_ended && record_cause(push_record) == CAUSE_QUIESCE_LOSS);
  cp_los_abort_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    los_ended && record_cause(push_record) == CAUSE_WATCHDOG);
  cp_los_capture_timeout :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    los_ended && record_cause(push_record) == CAUSE_CAPTURE_TIMEOUT);

  // session modes
  cp_session_offline :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    session_state == SESSION_OFFLINE);
  cp_session_online_partition :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    session_state == SESSION_ONLINE && session_target < ONLINE_TARGET_W'(NUM_PARTITIONS));
  cp_session_online_clock :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    session_state == SESSION_ONLINE && session_target == ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK));
  cp_session_bypass :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.bypass);

  // boot outcomes
  cp_boot_stored :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.valid && !boot_status.fallback);
  cp_boot_fallback_axi_error :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_AXI_ERROR);
  cp_boot_fallback_header_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_HEADER_CRC);
  cp_boot_fallback_header_field :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_HEADER_FIELD);
  cp_boot_fallback_record_crc :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_RECORD_CRC);
  cp_boot_fallback_record_type :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_RECORD_TYPE);
  cp_boot_fallback_range :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_RANGE);
  cp_boot_fallback_offline_count :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_OFFLINE_COUNT);
  cp_boot_fallback_watchdog :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    boot_status.done && boot_status.fallback && boot_status.cause == BOOT_CAUSE_WATCHDOG);

  // repair outcomes of MBIST records
  cp_repair_none :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status != STATUS_SKIPPED
    && mbist_detail.repair == REPAIR_NONE);
  cp_repair_repaired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status != STATUS_SKIPPED
    && mbist_detail.repair == REPAIR_REPAIRED);
  cp_repair_unrepairable :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status != STATUS_SKIPPED
    && mbist_detail.repair == REPAIR_UNREPAIRABLE);
  cp_repair_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status != STATUS_SKIPPED
    && mbist_detail.repair == REPAIR_DISABLED);
  cp_repair_mixed_range_disabled :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |mixed_disabled);
  cp_repair_mixed_range_repaired :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    |mixed_repaired);
  cp_mbist_search_detail :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && push_record.status == STATUS_FAIL
    && mbist_detail.search);
  cp_repair_cam_overflow :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_MBIST && mbist_detail.cam_overflow);
  cp_fuse_program_request :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    o_fuse_prog_valid);

  // trim and trace outcomes
  cp_trim_tolerance :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && record_cause(push_record) == CAUSE_TOLERANCE);
  cp_trim_invalid_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRIM && record_cause(push_record) == CAUSE_INVALID_WINDOW);
  cp_trace_limit :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && record_cause(push_record) == CAUSE_LIMIT);
  cp_trace_invalid_window :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    push_valid && push_record.kind == KIND_TRACE && record_cause(push_record) == CAUSE_INVALID_WINDOW);

  // resets in mid-traffic
  cp_core_reset_in_session :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(session_busy));
  cp_core_reset_in_apb :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(i_psel));
  cp_core_reset_in_axi :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(axi_busy));
  cp_core_reset_in_fuse_load :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(i_fuse_valid));
  cp_core_reset_in_fuse_program :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(o_fuse_prog_valid) && !$past(i_fuse_prog_ready));
  cp_core_reset_in_march :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(|o_mem_en));
  cp_core_reset_in_scan :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(|o_shift));
  cp_ref_reset_in_osc_test :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_ref_rst_n && !ref_reset_seen_r && osc_running_r);
  cp_osc_reset_in_osc_test :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_osc_rst_n && osc_running_r);
  cp_pll_reset_in_osc_test :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    !i_pll_obs_rst_n && osc_running_r);

endmodule
