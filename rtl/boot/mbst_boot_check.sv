module mbst_boot_check
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic           [8*RECORD_BYTES-1:0] i_unit,
    input  capture_table_t                      i_capture_table,
    input  logic                                i_capture_loaded,
    input  logic                                i_test_seen,
    output logic                                o_valid,
    output logic                                o_header_ok,
    output logic                                o_type_ok,
    output logic                                o_range_ok,
    output logic                                o_test,
    output logic                                o_capture,
    output logic                                o_offline
);

  localparam int RANGE_SLOTS = 3;
  localparam int SIG_SLOTS = 3;
  localparam int UCODE_SLOTS = 8;
  localparam int SIG_ROOM_W = SIG_ADDR_W + 1;

  flash_header_t header;
  flash_record_t record;
  test_desc_t desc;
  lbist_fields_t lbist;
  mbist_fields_t mbist;
  trim_fields_t trim;
  trace_fields_t trace;
  range_entry_t [RANGE_SLOTS-1:0] range_entries;
  capture_table_t capture_entries;

  assign header = flash_header_t'(i_unit);
  assign record = flash_record_t'(i_unit);
  assign desc   = test_desc_t'(record.payload);
  assign lbist  = desc.fields.lbist;
  assign mbist  = desc.fields.mbist;
  assign trim   = desc.fields.trim;
  assign trace  = desc.fields.trace;

  always_comb begin
    for (int entry = 0; entry < CAPTURE_ENTRIES; entry++) begin
      capture_entries[entry] = capture_proc_t'(record.payload[8*entry+:$bits(capture_proc_t)]);
    end
  end

  always_comb begin
    for (int slot = 0; slot < RANGE_SLOTS; slot++) begin
      range_entries[slot] =
          range_entry_t'(record.payload[slot*$bits(range_entry_t)+:$bits(range_entry_t)]);
    end
  end

  // fields without a range rule
  logic unused_fields;

  assign unused_fields = ^{
    header.crc,
    header.reserved_high,
    header.seed_count,
    header.quiesce_timeout,
    header.quiesce_debounce,
    header.clksel_timeout,
    header.lock_timeout,
    header.reset_policy,
    header.reserved_budget,
    header.budget,
    header.reserved_flags,
    header.bypass,
    record.crc,
    record.reserved,
    lbist.reserved,
    lbist.reserved_capture,
    mbist.reserved,
    mbist.background,
    mbist.fast_row,
    trim.reserved,
    trim.tolerance,
    trim.reciprocal,
    trace.reserved,
    trace.reserved_window
  };

  // (chain_length << interval_log) >= MIN_INTERVAL_SHIFTS
  function automatic logic interval_long_enough(input logic [CHAIN_LEN_W-1:0] chain_length,
                                                input logic [INTERVAL_LOG_W-1:0] interval_log);
    logic [CHAIN_LEN_W+3:0] shifted;
    if (interval_log >= INTERVAL_LOG_W'($clog2(MIN_INTERVAL_SHIFTS))) begin
      return chain_length != '0;
    end
    shifted = (CHAIN_LEN_W + 4)'(chain_length) << interval_log;
    return shifted >= (CHAIN_LEN_W + 4)'(MIN_INTERVAL_SHIFTS);
  endfunction

  // first stage: field compares
  logic                         s1_valid_r;
  logic                         s1_magic_ok_r;
  logic                         s1_count_ok_r;
  logic                         s1_is_test_r;
  logic                         s1_is_sig_r;
  logic                         s1_is_ucode_r;
  logic                         s1_is_xmask_r;
  logic                         s1_is_range_r;
  logic                         s1_is_trim_table_r;
  logic                         s1_is_capture_table_r;
  logic                         s1_common_ok_r;
  test_kind_e                   s1_kind_r;
  logic                         s1_offline_r;
  logic                         s1_lbist_ok_r;
  logic                         s1_capture_ok_r;
  logic       [  PATTERN_W-1:0] s1_intervals_floor_r;
  logic                         s1_intervals_partial_r;
  logic       [ SIG_ROOM_W-1:0] s1_sig_room_r;
  logic                         s1_mbist_ok_r;
  logic                         s1_trim_ok_r;
  logic                         s1_trace_ok_r;
  logic                         s1_sig_ok_r;
  logic                         s1_ucode_ok_r;
  logic                         s1_xmask_ok_r;
  logic                         s1_range_ok_r;
  logic                         s1_trim_table_ok_r;
  logic                         s1_capture_table_ok_r;

  logic                         kind_built;
  logic                         target_ok;
  logic                         mode_ok;
  logic                         lbist_ok;
  logic       [  PATTERN_W-1:0] pattern_mask;
  logic                         mbist_ok;
  logic                         trim_ok;
  logic                         trace_ok;
  logic                         range_entries_ok;
  logic       [CAPTURE_IDX_W:0] capture_used;
  logic       [CAPTURE_IDX_W:0] capture_end;
  logic                         capture_los;
  logic                         capture_ok;
  logic                         capture_masks_ok;

  always_comb begin
    kind_built = (desc.common.kind == KIND_LBIST) || (desc.common.kind == KIND_MBIST) || OSC_EN;

    target_ok  = 1'b1;
    if ((desc.common.kind == KIND_LBIST) || (desc.common.kind == KIND_MBIST)) begin
      target_ok = 32'(desc.common.target) < NUM_PARTITIONS;
    end

    mode_ok = (desc.common.offline || desc.common.online) && (!desc.common.online || ONLINE_EN);

    lbist_ok = (lbist.seed != '0)
        && (lbist.patterns != '0)
        && (32'(lbist.patterns) <= MAX_PATTERNS)
        && (lbist.chain_length != '0)
        && (32'(lbist.chain_length) <= MAX_CHAIN_LENGTH)
        && (32'(lbist.interval_log) <= MAX_INTERVAL_LOG)
        && interval_long_enough(lbist.chain_length, lbist.interval_log);
    pattern_mask = ~({PATTERN_W{1'b1}} << lbist.interval_log);

    // capture entries first to first + n - 1 of the table loaded so far
    capture_used = (CAPTURE_IDX_W + 1)'(lbist.capture_count) + (CAPTURE_IDX_W + 1)'(1);
    capture_end = (CAPTURE_IDX_W + 1)'(lbist.capture_first) + capture_used;
    capture_los = 1'b0;
    for (int entry = 0; entry < CAPTURE_ENTRIES; entry++) begin
      if ((32'(entry) >= 32'(lbist.capture_first)) && (32'(entry) < 32'(capture_end))
          && i_capture_table[entry].los) begin
        capture_los = 1'b1;
      end
    end
    capture_ok = (32'(capture_end) <= CAPTURE_ENTRIES) && (lbist.at_speed || !capture_los);

    mbist_ok = (mbist.address_bits != '0)
        && (32'(mbist.address_bits) <= MEM_ADDR_WIDTH)
        && (mbist.column_bits <= mbist.address_bits)
        && (mbist.first_macro <= mbist.last_macro)
        && (mbist.data_width != '0)
        && (32'(mbist.data_width) <= MEM_DATA_WIDTH)
        && (mbist.read_latency != '0)
        && (!mbist.repair_enable || REPAIR_EN)
        && (mbist.builtin_program || (32'(mbist.program_start) < UCODE_DEPTH));

    trim_ok = (32'(trim.window) >= MIN_WINDOW)
        && (32'(trim.window) <= MAX_WINDOW)
        && (trim.target_count != '0);

    trace_ok = (32'(trace.window) >= MIN_WINDOW)
        && (32'(trace.window) <= MAX_WINDOW)
        && (trace.samples >= 8'd3)
        && (trace.osc_low <= trace.osc_high)
        && (trace.pll_low <= trace.pll_high);

    capture_masks_ok = 1'b1;
    for (int entry = 0; entry < CAPTURE_ENTRIES; entry++) begin
      if (capture_entries[entry].mask == '0) begin
        capture_masks_ok = 1'b0;
      end
    end

    range_entries_ok = 1'b1;
    for (int slot = 0; slot < RANGE_SLOTS; slot++) begin
      if (slot < 32'(record.count)) begin
        if (range_entries[slot].valid
            && ((32'(range_entries[slot].partition) >= NUM_PARTITIONS)
                || (32'(range_entries[slot].chain) >= NUM_CHAINS)
                || (range_entries[slot].first_pattern > range_entries[slot].last_pattern))) begin
          range_entries_ok = 1'b0;
        end
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      s1_valid_r <= 1'b0;
    end else begin
      s1_valid_r <= i_valid;
    end
  end

  always_ff @(posedge i_clk) begin
    if (i_valid) begin
      s1_magic_ok_r <= header.magic == FLASH_MAGIC;
      s1_count_ok_r <= 32'(header.record_count) <= MAX_ENTRIES;

      s1_is_test_r <= record.kind == RECORD_TEST;
      s1_is_sig_r <= record.kind == RECORD_SIGNATURES;
      s1_is_ucode_r <= record.kind == RECORD_MICROCODE;
      s1_is_xmask_r <= record.kind == RECORD_XMASK;
      s1_is_range_r <= record.kind == RECORD_RANGE_MASK;
      s1_is_trim_table_r <= record.kind == RECORD_TRIM_TABLE;
      s1_is_capture_table_r <= record.kind == RECORD_CAPTURE_TABLE;

      s1_common_ok_r <= kind_built && target_ok && mode_ok && (desc.common.watchdog != '0);
      s1_kind_r <= desc.common.kind;
      s1_offline_r <= desc.common.offline;

      s1_lbist_ok_r <= lbist_ok;
      s1_capture_ok_r <= capture_ok;
      s1_intervals_floor_r <= lbist.patterns >> lbist.interval_log;
      s1_intervals_partial_r <= (lbist.patterns & pattern_mask) != '0;
      s1_sig_room_r <= SIG_ROOM_W'(SIG_DEPTH) - SIG_ROOM_W'(lbist.sig_base);

      s1_mbist_ok_r <= mbist_ok;
      s1_trim_ok_r <= trim_ok;
      s1_trace_ok_r <= trace_ok;

      s1_sig_ok_r <= (record.count != '0)
          && (32'(record.count) <= SIG_SLOTS)
          && (32'(record.index) + 32'(record.count) <= SIG_DEPTH);
      s1_ucode_ok_r <= (record.count != '0)
          && (32'(record.count) <= UCODE_SLOTS)
          && (32'(record.index) + 32'(record.count) <= UCODE_DEPTH);
      s1_xmask_ok_r <= 32'(record.index) < NUM_PARTITIONS;
      s1_range_ok_r <= (record.count != '0)
          && (32'(record.count) <= RANGE_SLOTS)
          && (32'(record.index) + 32'(record.count) <= RANGE_ENTRIES)
          && range_entries_ok;
      s1_trim_table_ok_r <= OSC_EN;
      s1_capture_table_ok_r <= capture_masks_ok && !i_capture_loaded && !i_test_seen;
    end
  end

  // second stage: signature fit and per-type select
  // base + ceil(patterns / 2^k) <= SIG_DEPTH is tested as
  // floor(patterns / 2^k) <= (SIG_DEPTH - base) - partial, which needs no adder
  // on the wide quotient.
  logic                  sig_fit;
  logic                  test_ok;
  logic [SIG_ROOM_W-1:0] sig_room_left;

  always_comb begin
    sig_room_left = s1_sig_room_r - SIG_ROOM_W'(s1_intervals_partial_r);
    sig_fit = s1_intervals_floor_r <= PATTERN_W'(sig_room_left);

    case (s1_kind_r)
      KIND_LBIST: test_ok = s1_lbist_ok_r && s1_capture_ok_r && sig_fit;
      KIND_MBIST: test_ok = s1_mbist_ok_r;
      KIND_TRIM: test_ok = s1_trim_ok_r;
      default: test_ok = s1_trace_ok_r;
    endcase
    test_ok = test_ok && s1_common_ok_r;
  end

  logic valid_r;
  logic header_ok_r;
  logic type_ok_r;
  logic range_ok_r;
  logic test_r;
  logic capture_r;
  logic offline_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      header_ok_r <= s1_magic_ok_r && s1_count_ok_r;
      type_ok_r <= s1_is_test_r || s1_is_sig_r || s1_is_ucode_r || s1_is_xmask_r
          || s1_is_range_r || s1_is_trim_table_r || s1_is_capture_table_r;
      range_ok_r <= (s1_is_test_r && test_ok)
          || (s1_is_sig_r && s1_sig_ok_r)
          || (s1_is_ucode_r && s1_ucode_ok_r)
          || (s1_is_xmask_r && s1_xmask_ok_r)
          || (s1_is_range_r && s1_range_ok_r)
          || (s1_is_trim_table_r && s1_trim_table_ok_r)
          || (s1_is_capture_table_r && s1_capture_table_ok_r);
      test_r <= s1_is_test_r;
      capture_r <= s1_is_capture_table_r;
      offline_r <= s1_offline_r;
    end
  end

  assign o_valid = valid_r;
  assign o_header_ok = header_ok_r;
  assign o_type_ok = type_ok_r;
  assign o_range_ok = range_ok_r;
  assign o_test = test_r;
  assign o_capture = capture_r;
  assign o_offline = offline_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_range_ok |-> o_type_ok)
  else $error("check: range pass on an unknown type");
`endif

endmodule
