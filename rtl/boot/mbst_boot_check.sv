module mbst_boot_check
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH
) (
    input  logic                                i_clk,
    input  logic                                i_rst_n,
    input  logic                                i_valid,
    input  logic           [8*RECORD_BYTES-1:0] i_unit,
    input  capture_table_t                      i_capture_table,
    input  logic                                i_capture_loaded,
    input  logic                                i_test_seen,
    input  logic                                i_dump_loaded,
    input  logic           [  SEED_COUNT_W-1:0] i_seed_count,
    input  logic           [  SEED_BLOCK_W-1:0] i_seed_block,
    input  logic           [  SEED_COUNT_W-1:0] i_seeds_left,
    output logic                                o_valid,
    output logic                                o_header_ok,
    output logic           [  SEED_BLOCK_W-1:0] o_seed_blocks,
    output logic                                o_type_ok,
    output logic                                o_range_ok,
    output logic                                o_seed_order_ok,
    output logic                                o_seed_field_ok,
    output logic                                o_test,
    output logic                                o_capture,
    output logic                                o_dump,
    output logic                                o_offline
);

  localparam int RANGE_SLOTS = 3;
  localparam int SIG_SLOTS = 3;
  localparam int UCODE_SLOTS = PAYLOAD_W / INSTR_W;
  localparam int SIG_ROOM_W = SIG_ADDR_W + 1;
  localparam int SEEDED_W = SEED_COUNT_W + (1 << SEED_PERIOD_LOG_W) - 1;
  localparam int TOTAL_W = ((PATTERN_W > SEEDED_W) ? PATTERN_W : SEEDED_W) + 1;
  localparam int SPAN_W = SIG_ROOM_W + MAX_INTERVAL_LOG;
  localparam int SEED_END_W = SEED_COUNT_W + 1;
  localparam int DUMP_ALIGN_W = $clog2(DUMP_SLOT_BYTES);
  localparam int DUMP_BLOCK_W = AXI_ADDR_W - DUMP_ALIGN_W;

  // ceil(n / 3) is taken as ((n + 2) * 683) >> 11, which is exact for every
  // n below 1024 and needs no divider.
  localparam int THIRD_MULTIPLIER = 683;
  localparam int THIRD_SHIFT = 11;
  localparam int THIRD_W = SEED_COUNT_W + THIRD_SHIFT;

  if (MIN_SEED_SHIFTS > 8) begin : g_seed_shifts_check
    $error("mbst_boot_check: the pattern shift rule covers a minimum of at most 8");
  end

  flash_header_t header;
  flash_record_t record;
  test_desc_t desc;
  lbist_fields_t lbist;
  mbist_fields_t mbist;
  trim_fields_t trim;
  trace_fields_t trace;
  range_entry_t [RANGE_SLOTS-1:0] range_entries;
  march_instr_t [UCODE_SLOTS-1:0] instrs;
  capture_table_t capture_entries;
  dump_record_t dump;

  assign header = flash_header_t'(i_unit);
  assign record = flash_record_t'(i_unit);
  assign desc   = test_desc_t'(record.payload);
  assign lbist  = desc.fields.lbist;
  assign mbist  = desc.fields.mbist;
  assign trim   = desc.fields.trim;
  assign trace  = desc.fields.trace;
  assign dump   = dump_record_t'(record.payload);

  always_comb begin
    for (int entry = 0; entry < CAPTURE_ENTRIES; entry++) begin
      capture_entries[entry] = capture_proc_t'(record.payload[8*entry+:$bits(capture_proc_t)]);
    end
  end

  assign instrs = record.payload[UCODE_SLOTS*INSTR_W-1:0];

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
    dump.timeout,
    lbist.reserved,
    lbist.reserved_capture,
    mbist.reserved,
    mbist.background,
    mbist.fast_row,
    trim.reserved,
    trim.tolerance,
    trim.reciprocal,
    trace.reserved,
    trace.reserved_window,
    instrs[0].down,
    instrs[0].end_flag,
    instrs[1].down,
    instrs[1].end_flag,
    instrs[2].down,
    instrs[2].end_flag,
    instrs[3].down,
    instrs[3].end_flag
  };

  // (chain_length << exponent) >= minimum
  function automatic logic shifts_reach(input logic [CHAIN_LEN_W-1:0] chain_length,
                                        input logic [INTERVAL_LOG_W-1:0] exponent,
                                        input int minimum);
    logic [CHAIN_LEN_W+3:0] shifted;
    if (exponent >= INTERVAL_LOG_W'($clog2(minimum))) begin
      return chain_length != '0;
    end
    shifted = (CHAIN_LEN_W + 4)'(chain_length) << exponent;
    return shifted >= (CHAIN_LEN_W + 4)'(minimum);
  endfunction

  // (patterns * chain_length) >= MIN_SEED_SHIFTS, with a small multiplier
  // because a factor of 8 or more settles it
  function automatic logic pattern_shifts_reach(input logic [PATTERN_W-1:0] patterns,
                                                input logic [CHAIN_LEN_W-1:0] chain_length);
    logic [5:0] product;
    if ((patterns >= PATTERN_W'(MIN_SEED_SHIFTS))
        || (chain_length >= CHAIN_LEN_W'(MIN_SEED_SHIFTS))) begin
      return (patterns != '0) && (chain_length != '0);
    end
    product = 6'(patterns[2:0]) * 6'(chain_length[2:0]);
    return product >= 6'(MIN_SEED_SHIFTS);
  endfunction

  // instruction rules of each element type, operations past the last index unchecked
  function automatic logic instr_ok(input march_element_e element, input logic solid,
                                    input logic [2:0] last_op,
                                    input march_op_t [MARCH_OPS-1:0] ops);
    logic ok;
    case (element)
      ELEMENT_TWO_PORT: begin
        ok = !solid && (last_op == 3'd1)
            && (ops[0].action == ACTION_READ) && (ops[0].mode == '0)
            && (ops[1].action == ACTION_WRITE) && (ops[1].mode == '0);
      end
      ELEMENT_TCAM: ok = 1'b1;
      default: ok = !solid;
    endcase
    for (int op = 0; op < MARCH_OPS; op++) begin
      if (op <= 32'(last_op)) begin
        case (element)
          ELEMENT_ONE_PORT: begin
            if (((ops[op].action != ACTION_WRITE) && (ops[op].action != ACTION_READ))
                || (ops[op].mode != '0)) begin
              ok = 1'b0;
            end
          end
          ELEMENT_TCAM: begin
            if ((ops[op].action == march_action_e'(2'd3))
                || ((ops[op].action != ACTION_SEARCH) && ops[op].mode[1])) begin
              ok = 1'b0;
            end
          end
          ELEMENT_BIT_WALK: begin
            if ((ops[op].action != ACTION_SEARCH) || (ops[op].mode != 2'(OUTCOME_MISS))) begin
              ok = 1'b0;
            end
          end
          default: ;
        endcase
      end
    end
    return ok;
  endfunction

  // first stage: field compares
  logic                          s1_valid_r;
  logic                          s1_magic_ok_r;
  logic                          s1_count_ok_r;
  logic                          s1_seed_count_ok_r;
  logic       [SEED_BLOCK_W-1:0] s1_seed_blocks_r;
  logic                          s1_is_test_r;
  logic                          s1_is_sig_r;
  logic                          s1_is_ucode_r;
  logic                          s1_is_xmask_r;
  logic                          s1_is_range_r;
  logic                          s1_is_trim_table_r;
  logic                          s1_is_capture_table_r;
  logic                          s1_is_dump_r;
  logic                          s1_common_ok_r;
  test_kind_e                    s1_kind_r;
  logic                          s1_offline_r;
  logic                          s1_lbist_ok_r;
  logic                          s1_capture_ok_r;
  logic                          s1_seeded_ok_r;
  logic       [     TOTAL_W-1:0] s1_total_r;
  logic       [      SPAN_W-1:0] s1_sig_span_r;
  logic                          s1_mbist_ok_r;
  logic                          s1_trim_ok_r;
  logic                          s1_trace_ok_r;
  logic                          s1_sig_ok_r;
  logic                          s1_ucode_ok_r;
  logic                          s1_xmask_ok_r;
  logic                          s1_range_ok_r;
  logic                          s1_trim_table_ok_r;
  logic                          s1_capture_table_ok_r;
  logic                          s1_dump_ok_r;
  logic                          s1_is_seed_block_r;
  logic                          s1_block_index_ok_r;
  logic                          s1_block_count_ok_r;
  logic                          s1_block_seeds_ok_r;

  logic                          kind_built;
  logic                          target_ok;
  logic                          mode_ok;
  logic                          dump_flag_ok;
  logic                          seed_fields_ok;
  logic                          lbist_ok;
  logic       [  SEED_END_W-1:0] seed_end;
  logic                          seeded_ok;
  logic       [    SEEDED_W-1:0] seeded_patterns;
  logic       [     THIRD_W-1:0] seed_thirds;
  logic                          mbist_ok;
  logic                          instrs_ok;
  logic                          trim_ok;
  logic                          trace_ok;
  logic                          range_entries_ok;
  logic       [ CAPTURE_IDX_W:0] capture_used;
  logic       [ CAPTURE_IDX_W:0] capture_end;
  logic                          capture_los;
  logic                          capture_ok;
  logic                          capture_masks_ok;
  logic       [             7:0] block_count;
  logic                          block_seeds_ok;
  logic       [  DUMP_BLOCK_W:0] dump_block_end;
  logic                          dump_ok;

  always_comb begin
    kind_built = (desc.common.kind == KIND_LBIST) || (desc.common.kind == KIND_MBIST) || OSC_EN;

    target_ok  = 1'b1;
    if ((desc.common.kind == KIND_LBIST) || (desc.common.kind == KIND_MBIST)) begin
      target_ok = 32'(desc.common.target) < NUM_PARTITIONS;
    end

    mode_ok = (desc.common.offline || desc.common.online) && (!desc.common.online || ONLINE_EN);

    dump_flag_ok = !desc.common.dump || ((desc.common.kind == KIND_LBIST) && desc.common.retry);

    // bits [63:40] belong to LBIST, and bit 63 is reserved in every kind
    seed_fields_ok = !desc.common.reserved_seed
        && ((desc.common.kind == KIND_LBIST)
            || ((desc.common.seed_base == '0) && (desc.common.seed_count == '0)
                && (desc.common.seed_period_log == '0)));

    lbist_ok = (lbist.seed != '0)
        && (lbist.patterns != '0)
        && (32'(lbist.patterns) <= MAX_PATTERNS)
        && (lbist.chain_length != '0)
        && (32'(lbist.chain_length) <= MAX_CHAIN_LENGTH)
        && (32'(lbist.interval_log) <= MAX_INTERVAL_LOG)
        && shifts_reach(lbist.chain_length, lbist.interval_log, MIN_INTERVAL_SHIFTS);

    // seed base and period are checked only when seeds are used
    seed_end = SEED_END_W'(desc.common.seed_base) + SEED_END_W'(desc.common.seed_count);
    seeded_ok = (desc.common.seed_count == '0)
        || ((seed_end <= SEED_END_W'(i_seed_count))
            && (32'(desc.common.seed_period_log) <= MAX_SEED_PERIOD_LOG)
            && shifts_reach(lbist.chain_length, INTERVAL_LOG_W'(desc.common.seed_period_log),
                            MIN_SEED_SHIFTS) &&
        pattern_shifts_reach(lbist.patterns, lbist.chain_length));
    seeded_patterns = SEEDED_W'(desc.common.seed_count) << desc.common.seed_period_log;

    seed_thirds = (THIRD_W'(header.seed_count[SEED_COUNT_W-1:0]) + THIRD_W'(SEEDS_PER_BLOCK - 1))
        * THIRD_W'(THIRD_MULTIPLIER);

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

    // base plus size at most 2^32, added in units of the 128-byte slot
    dump_block_end = (DUMP_BLOCK_W + 1)'(dump.base[AXI_ADDR_W-1:DUMP_ALIGN_W])
        + (DUMP_BLOCK_W + 1)'(dump.size[AXI_ADDR_W-1:DUMP_ALIGN_W]);
    dump_ok = (dump.base[DUMP_ALIGN_W-1:0] == '0)
        && (dump.size[DUMP_ALIGN_W-1:0] == '0)
        && (!dump_block_end[DUMP_BLOCK_W] || (dump_block_end[DUMP_BLOCK_W-1:0] == '0))
        && (dump.limit <= 32'(DUMP_LIMIT_MAX))
        && (dump.reserved == '0)
        && !i_dump_loaded;

    block_count = (i_seeds_left >= SEED_COUNT_W'(SEEDS_PER_BLOCK)) ? 8'(SEEDS_PER_BLOCK)
        : 8'(i_seeds_left);
    block_seeds_ok = 1'b1;
    for (int slot = 0; slot < SEEDS_PER_BLOCK; slot++) begin
      if ((slot < 32'(record.count)) && (record.payload[slot*PRPG_W+:PRPG_W] == '0)) begin
        block_seeds_ok = 1'b0;
      end
    end

    instrs_ok = 1'b1;
    for (int slot = 0; slot < UCODE_SLOTS; slot++) begin
      if ((slot < 32'(record.count)) && !instr_ok(
              instrs[slot].element, instrs[slot].solid, instrs[slot].last_op, instrs[slot].ops
          )) begin
        instrs_ok = 1'b0;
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
      s1_seed_count_ok_r <= 32'(header.seed_count) <= SEED_DEPTH;
      s1_seed_blocks_r <= SEED_BLOCK_W'(seed_thirds >> THIRD_SHIFT);

      s1_is_test_r <= record.kind == RECORD_TEST;
      s1_is_sig_r <= record.kind == RECORD_SIGNATURES;
      s1_is_ucode_r <= record.kind == RECORD_MICROCODE;
      s1_is_xmask_r <= record.kind == RECORD_XMASK;
      s1_is_range_r <= record.kind == RECORD_RANGE_MASK;
      s1_is_trim_table_r <= record.kind == RECORD_TRIM_TABLE;
      s1_is_capture_table_r <= record.kind == RECORD_CAPTURE_TABLE;
      s1_is_dump_r <= record.kind == RECORD_DUMP_BUFFER;

      s1_common_ok_r <= kind_built && target_ok && mode_ok && seed_fields_ok && dump_flag_ok
          && (desc.common.watchdog != '0);
      s1_kind_r <= desc.common.kind;
      s1_offline_r <= desc.common.offline;

      s1_lbist_ok_r <= lbist_ok;
      s1_capture_ok_r <= capture_ok;
      s1_seeded_ok_r <= seeded_ok;
      s1_total_r <= TOTAL_W'(lbist.patterns) + TOTAL_W'(seeded_patterns);
      s1_sig_span_r <= SPAN_W'(SIG_ROOM_W'(SIG_DEPTH) - SIG_ROOM_W'(lbist.sig_base))
          << lbist.interval_log;

      s1_mbist_ok_r <= mbist_ok;
      s1_trim_ok_r <= trim_ok;
      s1_trace_ok_r <= trace_ok;

      s1_sig_ok_r <= (record.count != '0)
          && (32'(record.count) <= SIG_SLOTS)
          && (32'(record.index) + 32'(record.count) <= SIG_DEPTH);
      s1_ucode_ok_r <= (record.count != '0)
          && (32'(record.count) <= UCODE_SLOTS)
          && (32'(record.index) + 32'(record.count) <= UCODE_DEPTH)
          && instrs_ok;
      s1_xmask_ok_r <= 32'(record.index) < NUM_PARTITIONS;
      s1_range_ok_r <= (record.count != '0)
          && (32'(record.count) <= RANGE_SLOTS)
          && (32'(record.index) + 32'(record.count) <= RANGE_ENTRIES)
          && range_entries_ok;
      s1_trim_table_ok_r <= OSC_EN;
      s1_capture_table_ok_r <= capture_masks_ok && !i_capture_loaded && !i_test_seen;
      s1_dump_ok_r <= dump_ok;

      s1_is_seed_block_r <= record.kind == RECORD_SEED_BLOCK;
      s1_block_index_ok_r <= record.index == 8'(i_seed_block);
      s1_block_count_ok_r <= record.count == block_count;
      s1_block_seeds_ok_r <= block_seeds_ok;
    end
  end

  // second stage: pattern total, signature fit and per-type select
  // base + ceil(T / 2^k) <= SIG_DEPTH is tested as T <= (SIG_DEPTH - base) << k,
  // so the total needs no shift after its adder. A span cut short by k above
  // MAX_INTERVAL_LOG only matters for a record that fails on k anyway.
  logic total_ok;
  logic sig_fit;
  logic test_ok;

  always_comb begin
    total_ok = s1_total_r <= TOTAL_W'(MAX_PATTERNS);
    sig_fit  = SPAN_W'(s1_total_r) <= s1_sig_span_r;

    case (s1_kind_r)
      KIND_LBIST:
      test_ok = s1_lbist_ok_r && s1_capture_ok_r && s1_seeded_ok_r && total_ok && sig_fit;
      KIND_MBIST: test_ok = s1_mbist_ok_r;
      KIND_TRIM: test_ok = s1_trim_ok_r;
      default: test_ok = s1_trace_ok_r;
    endcase
    test_ok = test_ok && s1_common_ok_r;
  end

  logic                    valid_r;
  logic                    header_ok_r;
  logic [SEED_BLOCK_W-1:0] seed_blocks_r;
  logic                    type_ok_r;
  logic                    range_ok_r;
  logic                    seed_order_ok_r;
  logic                    seed_field_ok_r;
  logic                    test_r;
  logic                    capture_r;
  logic                    dump_r;
  logic                    offline_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      valid_r <= 1'b0;
    end else begin
      valid_r <= s1_valid_r;
    end
  end

  always_ff @(posedge i_clk) begin
    if (s1_valid_r) begin
      header_ok_r <= s1_magic_ok_r && s1_count_ok_r && s1_seed_count_ok_r;
      seed_blocks_r <= s1_seed_blocks_r;
      type_ok_r <= s1_is_test_r || s1_is_sig_r || s1_is_ucode_r || s1_is_xmask_r
          || s1_is_range_r || s1_is_trim_table_r || s1_is_capture_table_r || s1_is_dump_r;
      range_ok_r <= (s1_is_test_r && test_ok)
          || (s1_is_sig_r && s1_sig_ok_r)
          || (s1_is_ucode_r && s1_ucode_ok_r)
          || (s1_is_xmask_r && s1_xmask_ok_r)
          || (s1_is_range_r && s1_range_ok_r)
          || (s1_is_trim_table_r && s1_trim_table_ok_r)
          || (s1_is_capture_table_r && s1_capture_table_ok_r)
          || (s1_is_dump_r && s1_dump_ok_r);
      seed_order_ok_r <= s1_is_seed_block_r && s1_block_index_ok_r;
      seed_field_ok_r <= s1_block_count_ok_r && s1_block_seeds_ok_r;
      test_r <= s1_is_test_r;
      capture_r <= s1_is_capture_table_r;
      dump_r <= s1_is_dump_r;
      offline_r <= s1_offline_r;
    end
  end

  assign o_valid = valid_r;
  assign o_header_ok = header_ok_r;
  assign o_seed_blocks = seed_blocks_r;
  assign o_type_ok = type_ok_r;
  assign o_range_ok = range_ok_r;
  assign o_seed_order_ok = seed_order_ok_r;
  assign o_seed_field_ok = seed_field_ok_r;
  assign o_test = test_r;
  assign o_capture = capture_r;
  assign o_dump = dump_r;
  assign o_offline = offline_r;

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_valid && o_range_ok |-> o_type_ok)
  else $error("check: range pass on an unknown type");
`endif

endmodule
