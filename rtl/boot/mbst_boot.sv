module mbst_boot
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter logic [AXI_ADDR_W-1:0] FLASH_BASE = '0
) (
    input  logic                                           i_clk,
    input  logic                                           i_rst_n,
    output logic                                           o_arvalid,
    input  logic                                           i_arready,
    output logic           [                 AXI_ID_W-1:0] o_arid,
    output logic           [               AXI_ADDR_W-1:0] o_araddr,
    output logic           [                          7:0] o_arlen,
    output logic           [                          2:0] o_arsize,
    output logic           [                          1:0] o_arburst,
    output logic                                           o_arlock,
    output logic           [                          3:0] o_arcache,
    output logic           [                          2:0] o_arprot,
    input  logic                                           i_rvalid,
    output logic                                           o_rready,
    input  logic           [                 AXI_ID_W-1:0] i_rid,
    input  logic           [               AXI_DATA_W-1:0] i_rdata,
    input  logic           [                          1:0] i_rresp,
    input  logic                                           i_rlast,
    input  logic                                           i_watchdog_expired,
    output logic                                           o_sched_write,
    output logic           [                  ENTRY_W-1:0] o_sched_write_index,
    output test_desc_t                                     o_sched_write_desc,
    output logic                                           o_sig_write,
    output logic           [               SIG_ADDR_W-1:0] o_sig_write_addr,
    output logic           [                   MISR_W-1:0] o_sig_write_data,
    output logic                                           o_seed_write,
    output logic           [              SEED_ADDR_W-1:0] o_seed_write_addr,
    output logic           [                   PRPG_W-1:0] o_seed_write_data,
    output logic                                           o_ucode_write,
    output logic           [             UCODE_ADDR_W-1:0] o_ucode_write_addr,
    output march_instr_t                                   o_ucode_write_data,
    output logic                                           o_xmask_write,
    output logic           [                   PART_W-1:0] o_xmask_write_partition,
    output logic           [               NUM_CHAINS-1:0] o_xmask_write_data,
    output logic                                           o_range_write,
    output logic           [              RANGE_IDX_W-1:0] o_range_write_index,
    output range_entry_t                                   o_range_write_data,
    output logic                                           o_trim_table_write,
    output logic           [TRIM_TABLE_ENTRIES*TEMP_W-1:0] o_trim_table_data,
    output capture_table_t                                 o_capture_table,
    output boot_status_t                                   o_boot_status,
    output logic                                           o_boot_config_valid,
    output boot_config_t                                   o_boot_config,
    output fault_vec_t                                     o_fault_events
);

  localparam int UNIT_W = 8 * RECORD_BYTES;
  localparam int RECORD_SLOTS = 8;
  localparam int FALLBACK_ENTRIES = NUM_GROUPS + (OSC_EN ? 1 : 0);
  localparam int BEAT_INDEX_W = $clog2(RECORD_BEATS);
  localparam int UNIT_COUNT_W = $clog2(MAX_ENTRIES + SEED_BLOCKS + 1);
  localparam boot_config_t BOOT_CONFIG_RESET = '{dump: DUMP_CONFIG_RESET, default: '0};

  // boot states
  localparam logic [2:0] STATE_HEADER = 3'd0;
  localparam logic [2:0] STATE_RECORDS = 3'd1;
  localparam logic [2:0] STATE_DRAIN = 3'd2;
  localparam logic [2:0] STATE_CONFIG = 3'd3;
  localparam logic [2:0] STATE_FALLBACK = 3'd4;
  localparam logic [2:0] STATE_DONE = 3'd5;
  localparam logic [2:0] STATE_SEEDS = 3'd6;

  logic [2:0] state_r;
  logic       fetching;

  assign fetching = (state_r == STATE_HEADER) || (state_r == STATE_RECORDS)
      || (state_r == STATE_SEEDS);

  // read manager
  logic                    records_start_r;
  logic [UNIT_COUNT_W-1:0] unit_count_r;
  logic                    record_pop;
  logic                    beat_valid;
  logic [  AXI_DATA_W-1:0] beat_data;
  logic                    beat_error;

  mbst_boot_axi #(
      .FLASH_BASE  (FLASH_BASE),
      .RECORD_SLOTS(RECORD_SLOTS),
      .UNIT_COUNT_W(UNIT_COUNT_W)
  ) u_axi (
      .i_clk          (i_clk),
      .i_rst_n        (i_rst_n),
      .o_arvalid      (o_arvalid),
      .i_arready      (i_arready),
      .o_arid         (o_arid),
      .o_araddr       (o_araddr),
      .o_arlen        (o_arlen),
      .o_arsize       (o_arsize),
      .o_arburst      (o_arburst),
      .o_arlock       (o_arlock),
      .o_arcache      (o_arcache),
      .o_arprot       (o_arprot),
      .i_rvalid       (i_rvalid),
      .o_rready       (o_rready),
      .i_rid          (i_rid),
      .i_rdata        (i_rdata),
      .i_rresp        (i_rresp),
      .i_rlast        (i_rlast),
      .i_enable       (fetching),
      .i_records_start(records_start_r),
      .i_unit_count   (unit_count_r),
      .i_record_pop   (record_pop),
      .o_beat_valid   (beat_valid),
      .o_beat_data    (beat_data),
      .o_beat_error   (beat_error)
  );

  // unit assembly
  // Beats are packed into 32-byte units. A complete unit stays in unit_r for
  // at least four cycles, which covers the three cycles of crc and range
  // checks before it is stored.
  logic [BEAT_INDEX_W-1:0] beat_index_r;
  logic [UNIT_W-AXI_DATA_W-1:0] assembly_r;
  logic [UNIT_W-1:0] unit_r;
  logic unit_valid_r;
  logic beat_first;
  logic beat_last;

  assign beat_first = beat_index_r == '0;
  assign beat_last  = beat_index_r == BEAT_INDEX_W'(RECORD_BEATS - 1);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_index_r <= '0;
      unit_valid_r <= 1'b0;
    end else begin
      unit_valid_r <= beat_valid && beat_last;
      if (beat_valid) begin
        beat_index_r <= beat_index_r + BEAT_INDEX_W'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (beat_valid) begin
      for (int beat = 0; beat < RECORD_BEATS - 1; beat++) begin
        if (32'(beat_index_r) == beat) begin
          assembly_r[beat*AXI_DATA_W+:AXI_DATA_W] <= beat_data;
        end
      end
      if (beat_last) begin
        unit_r <= {beat_data, assembly_r};
      end
    end
  end

  // crc and range checks
  logic crc_valid;
  logic crc_ok;
  logic check_valid;
  logic header_ok;
  logic [SEED_BLOCK_W-1:0] seed_blocks;
  logic type_ok;
  logic range_ok;
  logic seed_order_ok;
  logic seed_field_ok;
  logic [SEED_COUNT_W-1:0] seed_count_r;
  logic [SEED_BLOCK_W-1:0] seed_block_r;
  logic [SEED_COUNT_W-1:0] seeds_left_r;
  logic unit_test;
  logic unit_capture;
  logic unit_offline;
  capture_table_t capture_table_r;
  logic capture_loaded_r;
  logic test_seen_r;
  logic unit_dump_buffer;
  logic dump_loaded_r;

  mbst_boot_crc u_crc (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_valid(beat_valid),
      .i_first(beat_first),
      .i_last (beat_last),
      .i_data (beat_data),
      .o_valid(crc_valid),
      .o_ok   (crc_ok)
  );

  mbst_boot_check #(
      .ONLINE_EN     (ONLINE_EN),
      .REPAIR_EN     (REPAIR_EN),
      .OSC_EN        (OSC_EN),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH)
  ) u_check (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_valid         (unit_valid_r),
      .i_unit          (unit_r),
      .i_capture_table (capture_table_r),
      .i_capture_loaded(capture_loaded_r),
      .i_test_seen     (test_seen_r),
      .i_dump_loaded   (dump_loaded_r),
      .i_seed_count    (seed_count_r),
      .i_seed_block    (seed_block_r),
      .i_seeds_left    (seeds_left_r),
      .o_valid         (check_valid),
      .o_header_ok     (header_ok),
      .o_seed_blocks   (seed_blocks),
      .o_type_ok       (type_ok),
      .o_range_ok      (range_ok),
      .o_seed_order_ok (seed_order_ok),
      .o_seed_field_ok (seed_field_ok),
      .o_test          (unit_test),
      .o_capture       (unit_capture),
      .o_dump          (unit_dump_buffer),
      .o_offline       (unit_offline)
  );

  // An axi error is delayed as long as the unit checks, so a unit completed
  // before the failing beat is still judged ahead of the error.
  logic [2:0] beat_error_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      beat_error_r <= '0;
    end else begin
      beat_error_r <= {beat_error_r[1:0], beat_valid && beat_error};
    end
  end

  // unit decision
  logic          [             7:0] records_left_r;
  logic          [             7:0] record_index_r;
  logic          [     ENTRY_W-1:0] offline_tests_r;
  logic          [SEED_BLOCK_W-1:0] seed_blocks_r;
  logic                             failed_r;
  boot_cause_e                      cause_r;
  logic          [             7:0] failed_index_r;
  logic                             bypass_r;
  boot_config_t                     config_r;
  flash_header_t                    header;

  logic                             fail;
  boot_cause_e                      fail_cause;
  logic                             header_pass;
  logic                             record_pass;
  logic                             block_pass;
  logic                             last_record;
  logic                             last_block;

  assign header = flash_header_t'(unit_r);
  assign last_record = records_left_r == 8'd1;
  assign last_block = seed_block_r == seed_blocks_r - SEED_BLOCK_W'(1);

  // checked in mbst_boot_check
  logic unused_header_fields;

  assign unused_header_fields = ^{
    header.crc, header.reserved_high, header.seed_count[15:SEED_COUNT_W], header.reserved_budget,
    header.reserved_flags, header.magic
  };

  always_comb begin
    fail = 1'b0;
    fail_cause = BOOT_CAUSE_NONE;
    header_pass = 1'b0;
    record_pass = 1'b0;
    block_pass = 1'b0;

    if (fetching) begin
      if (beat_error_r[2]) begin
        fail = 1'b1;
        fail_cause = BOOT_CAUSE_AXI_ERROR;
      end else if (check_valid && (state_r == STATE_HEADER)) begin
        if (!crc_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_HEADER_CRC;
        end else if (!header_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_HEADER_FIELD;
        end else begin
          header_pass = 1'b1;
        end
      end else if (check_valid && (state_r == STATE_SEEDS)) begin
        if (!crc_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_SEED_CRC;
        end else if (!seed_order_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_SEED_ORDER;
        end else if (!seed_field_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_SEED_FIELD;
        end else begin
          block_pass = 1'b1;
        end
      end else if (check_valid) begin
        if (!crc_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_RECORD_CRC;
        end else if (!type_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_RECORD_TYPE;
        end else if (!range_ok) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_RANGE;
        end else if (unit_test && unit_offline && (32'(offline_tests_r) == MAX_OFFLINE_TESTS)) begin
          fail = 1'b1;
          fail_cause = BOOT_CAUSE_OFFLINE_COUNT;
        end else begin
          record_pass = 1'b1;
        end
      end
    end

    if (!fail && !failed_r && i_watchdog_expired && (fetching || (state_r == STATE_DRAIN))) begin
      fail = 1'b1;
      fail_cause = BOOT_CAUSE_WATCHDOG;
    end
  end

  // record and seed block counters
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      records_left_r  <= '0;
      record_index_r  <= '0;
      offline_tests_r <= '0;
      unit_count_r    <= '0;
      bypass_r        <= 1'b0;
      records_start_r <= 1'b0;
      seed_count_r    <= '0;
      seed_blocks_r   <= '0;
      seed_block_r    <= '0;
      seeds_left_r    <= '0;
    end else begin
      records_start_r <= header_pass && ((header.record_count != '0) || (seed_blocks != '0));
      if (header_pass) begin
        records_left_r <= header.record_count;
        unit_count_r   <= UNIT_COUNT_W'(header.record_count) + UNIT_COUNT_W'(seed_blocks);
        bypass_r       <= header.bypass;
        seed_count_r   <= header.seed_count[SEED_COUNT_W-1:0];
        seed_blocks_r  <= seed_blocks;
        seeds_left_r   <= header.seed_count[SEED_COUNT_W-1:0];
      end
      if (record_pass) begin
        records_left_r <= records_left_r - 8'd1;
        record_index_r <= record_index_r + 8'd1;
        if (unit_test && unit_offline) begin
          offline_tests_r <= offline_tests_r + ENTRY_W'(1);
        end
      end

      // a short last block wraps seeds_left_r, which nothing reads after it
      if (block_pass) begin
        seed_block_r <= seed_block_r + SEED_BLOCK_W'(1);
        seeds_left_r <= seeds_left_r - SEED_COUNT_W'(SEEDS_PER_BLOCK);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      failed_r       <= 1'b0;
      cause_r        <= BOOT_CAUSE_NONE;
      failed_index_r <= '0;
    end else if (fail && !failed_r) begin
      failed_r <= 1'b1;
      cause_r  <= fail_cause;
      if ((fail_cause != BOOT_CAUSE_AXI_ERROR) && (fail_cause != BOOT_CAUSE_WATCHDOG)) begin
        if (state_r == STATE_RECORDS) begin
          failed_index_r <= record_index_r;
        end else if (state_r == STATE_SEEDS) begin
          failed_index_r <= 8'(seed_block_r);
        end
      end
    end
  end

  // capture table
  // The table is written here rather than through the writer, because the
  // range check of the next record already reads it.
  flash_record_t unit_record;
  logic          unused_record_fields;

  assign unit_record = flash_record_t'(unit_r);
  assign unused_record_fields = ^{
    unit_record.crc, unit_record.reserved, unit_record.count, unit_record.index, unit_record.kind
  };

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      capture_table_r  <= CAPTURE_TABLE_RESET;
      capture_loaded_r <= 1'b0;
      test_seen_r      <= 1'b0;
    end else if (record_pass) begin
      if (unit_capture) begin
        for (int entry = 0; entry < CAPTURE_ENTRIES; entry++) begin
          capture_table_r[entry] <=
              capture_proc_t'(unit_record.payload[8*entry+:$bits(capture_proc_t)]);
        end
        capture_loaded_r <= 1'b1;
      end
      if (unit_test) begin
        test_seen_r <= 1'b1;
      end
    end
  end

  assign o_capture_table = capture_table_r;

  // header fields, and the dump buffer record when the image holds one
  dump_record_t dump_fields;
  logic         unused_dump_fields;

  assign dump_fields = dump_record_t'(unit_record.payload);
  assign unused_dump_fields = ^{dump_fields.reserved, dump_fields.limit[31:DUMP_LIMIT_W]};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r <= BOOT_CONFIG_RESET;
      dump_loaded_r <= 1'b0;
    end else begin
      if (header_pass) begin
        config_r.budget           <= header.budget;
        config_r.reset_policy     <= header.reset_policy;
        config_r.lock_timeout     <= header.lock_timeout;
        config_r.clksel_timeout   <= header.clksel_timeout;
        config_r.quiesce_debounce <= header.quiesce_debounce;
        config_r.quiesce_timeout  <= header.quiesce_timeout;
      end
      if (record_pass && unit_dump_buffer) begin
        config_r.dump.base    <= dump_fields.base;
        config_r.dump.size    <= dump_fields.size;
        config_r.dump.limit   <= dump_fields.limit[DUMP_LIMIT_W-1:0];
        config_r.dump.timeout <= dump_fields.timeout;
        dump_loaded_r         <= 1'b1;
      end
    end
  end

  // table writes
  logic writer_idle;
  logic writer_push;
  logic fallback_start;
  logic fallback_done;
  logic [ENTRY_W:0] tests_written;

  assign fallback_start = (state_r == STATE_DRAIN) && writer_idle && failed_r;
  assign writer_push = (record_pass && !unit_capture && !unit_dump_buffer) || block_pass;

  mbst_boot_writer #(
      .OSC_EN        (OSC_EN),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
      .RECORD_SLOTS  (RECORD_SLOTS)
  ) u_writer (
      .i_clk                  (i_clk),
      .i_rst_n                (i_rst_n),
      .i_push                 (writer_push),
      .i_push_record          (unit_r[UNIT_W-CRC_W-1:0]),
      .o_pop                  (record_pop),
      .i_fallback_start       (fallback_start),
      .o_fallback_done        (fallback_done),
      .o_idle                 (writer_idle),
      .o_tests_written        (tests_written),
      .o_sched_write          (o_sched_write),
      .o_sched_write_index    (o_sched_write_index),
      .o_sched_write_desc     (o_sched_write_desc),
      .o_sig_write            (o_sig_write),
      .o_sig_write_addr       (o_sig_write_addr),
      .o_sig_write_data       (o_sig_write_data),
      .o_ucode_write          (o_ucode_write),
      .o_ucode_write_addr     (o_ucode_write_addr),
      .o_ucode_write_data     (o_ucode_write_data),
      .o_xmask_write          (o_xmask_write),
      .o_xmask_write_partition(o_xmask_write_partition),
      .o_xmask_write_data     (o_xmask_write_data),
      .o_range_write          (o_range_write),
      .o_range_write_index    (o_range_write_index),
      .o_range_write_data     (o_range_write_data),
      .o_trim_table_write     (o_trim_table_write),
      .o_trim_table_data      (o_trim_table_data),
      .o_seed_write           (o_seed_write),
      .o_seed_write_addr      (o_seed_write_addr),
      .o_seed_write_data      (o_seed_write_data)
  );

  // boot sequence
  logic               config_valid_r;
  boot_status_t       status_r;
  fault_vec_t         fault_events_r;
  logic         [2:0] state_nxt;

  always_comb begin
    state_nxt = state_r;
    case (state_r)
      STATE_HEADER: begin
        if (fail) begin
          state_nxt = STATE_DRAIN;
        end else if (header_pass && (header.record_count != '0)) begin
          state_nxt = STATE_RECORDS;
        end else if (header_pass) begin
          state_nxt = (seed_blocks == '0) ? STATE_DRAIN : STATE_SEEDS;
        end
      end
      STATE_RECORDS: begin
        if (fail) begin
          state_nxt = STATE_DRAIN;
        end else if (record_pass && last_record) begin
          state_nxt = (seed_blocks_r == '0) ? STATE_DRAIN : STATE_SEEDS;
        end
      end
      STATE_SEEDS: begin
        if (fail || (block_pass && last_block)) begin
          state_nxt = STATE_DRAIN;
        end
      end
      STATE_DRAIN: begin
        if (writer_idle && !fail) begin
          state_nxt = failed_r ? STATE_FALLBACK : STATE_CONFIG;
        end
      end
      STATE_CONFIG: state_nxt = STATE_DONE;
      STATE_FALLBACK: begin
        if (fallback_done) begin
          state_nxt = STATE_DONE;
        end
      end
      default: state_nxt = STATE_DONE;
    endcase
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= STATE_HEADER;
      config_valid_r <= 1'b0;
      status_r       <= '0;
      fault_events_r <= '0;
    end else begin
      state_r        <= state_nxt;
      config_valid_r <= (state_r == STATE_DRAIN) && (state_nxt == STATE_CONFIG);
      fault_events_r <= '0;

      // success: the configuration pulse comes a cycle before done
      if (state_r == STATE_CONFIG) begin
        status_r.done    <= 1'b1;
        status_r.valid   <= 1'b1;
        status_r.bypass  <= bypass_r;
        status_r.entries <= tests_written;
      end

      if ((state_r == STATE_FALLBACK) && fallback_done) begin
        status_r.done                       <= 1'b1;
        status_r.fallback                   <= 1'b1;
        status_r.cause                      <= cause_r;
        status_r.failed_index               <= failed_index_r;
        status_r.entries                    <= (ENTRY_W + 1)'(FALLBACK_ENTRIES);
        fault_events_r[FAULT_BOOT_FALLBACK] <= 1'b1;
      end
    end
  end

  assign o_boot_status = status_r;
  assign o_boot_config_valid = config_valid_r;
  assign o_boot_config = config_r;
  assign o_fault_events = fault_events_r;

  // parameter checks
  if (FLASH_BASE[$clog2(RECORD_BYTES)-1:0] != '0) begin : g_base_check
    $error("mbst_boot: FLASH_BASE must be aligned to a record");
  end

`ifndef SYNTHESIS
  logic any_write;

  assign any_write = o_sched_write || o_sig_write || o_ucode_write || o_xmask_write
      || o_range_write || o_trim_table_write || o_seed_write;

  assert property (@(posedge i_clk) disable iff (!i_rst_n) crc_valid == check_valid)
  else $error("boot: crc and range checks out of step");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      unit_valid_r |=> !unit_valid_r ##1 !unit_valid_r ##1 !unit_valid_r)
  else $error("boot: unit replaced before its checks ended");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) record_pass |-> !failed_r)
  else $error("boot: record stored after a failure");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_pass |-> !failed_r && (state_r == STATE_SEEDS) && (seeds_left_r != '0))
  else $error("boot: seed block passed outside the seed table");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      block_pass && last_block |-> 32'(seeds_left_r) <= SEEDS_PER_BLOCK)
  else $error("boot: seeds left over after the last seed block");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_seed_write |-> 32'(o_seed_write_addr) < 32'(seed_count_r))
  else $error("boot: seed written past the header seed count");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_boot_status.done |=> o_boot_status.done && $stable(
      o_boot_status
  ))
  else $error("boot: status changed after done");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !(o_boot_status.valid && o_boot_status.fallback))
  else $error("boot: status both valid and fallback");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_boot_config_valid |-> !o_boot_status.done && !failed_r ##1 o_boot_status.done)
  else $error("boot: configuration pulse out of order");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_boot_status.done |-> !any_write && !o_boot_config_valid)
  else $error("boot: table write after done");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_fault_events[FAULT_BOOT_FALLBACK] |-> o_boot_status.fallback
          && !$past(
      o_boot_status.fallback
  ))
  else $error("boot: fallback fault without the fallback status");

  // every stored instruction keeps the rules of its element type
  function automatic logic stored_instr_legal(input march_element_e element, input logic solid,
                                              input logic [2:0] last_op,
                                              input march_op_t [MARCH_OPS-1:0] ops);
    logic [MARCH_OPS-1:0] used;
    logic [MARCH_OPS-1:0] reads;
    logic [MARCH_OPS-1:0] writes;
    logic [MARCH_OPS-1:0] searches;
    logic [MARCH_OPS-1:0] plain;
    logic [MARCH_OPS-1:0] planes;
    for (int op = 0; op < MARCH_OPS; op++) begin
      used[op] = op <= 32'(last_op);
      reads[op] = ops[op].action == ACTION_READ;
      writes[op] = ops[op].action == ACTION_WRITE;
      searches[op] = ops[op].action == ACTION_SEARCH;
      plain[op] = ops[op].mode == 2'd0;
      planes[op] = !ops[op].mode[1];
    end
    case (element)
      ELEMENT_ONE_PORT: return !solid && ((used & ~((reads | writes) & plain)) == '0);
      ELEMENT_TWO_PORT:
      return !solid && (used == MARCH_OPS'(2'b11)) && reads[0] && writes[1] && plain[0] && plain[1];
      ELEMENT_TCAM: return (used & ~(searches | ((reads | writes) & planes))) == '0;
      default: return !solid && ((used & ~(searches & plain)) == '0);
    endcase
  endfunction

  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_ucode_write |-> stored_instr_legal(
      o_ucode_write_data.element,
      o_ucode_write_data.solid,
      o_ucode_write_data.last_op,
      o_ucode_write_data.ops
  ))
  else $error("boot: instruction stored against the rules of its element");

  // capture table
  // entries first to first + count, walked pattern by pattern
  function automatic logic capture_selection_ok(input test_desc_t desc,
                                                input capture_table_t table_now);
    logic [CAPTURE_IDX_W:0] selected;
    if (desc.common.kind != KIND_LBIST) begin
      return 1'b1;
    end
    for (int pattern = 0; pattern < MAX_CAPTURE_USED; pattern++) begin
      selected = (CAPTURE_IDX_W + 1)'(desc.fields.lbist.capture_first)
          + (CAPTURE_IDX_W + 1)'(pattern);
      if (pattern <= 32'(desc.fields.lbist.capture_count)) begin
        if (32'(selected) >= CAPTURE_ENTRIES) begin
          return 1'b0;
        end
        if (table_now[selected[CAPTURE_IDX_W-1:0]].los && !desc.fields.lbist.at_speed) begin
          return 1'b0;
        end
      end
    end
    return 1'b1;
  endfunction

  // The first cycle after a reset is skipped, because after a reset of one cycle the past
  // value is still the table loaded before it.
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) && !$stable(
      capture_table_r
  ) |-> $past(
      record_pass && unit_capture
  ))
  else $error("boot: capture table changed without a passing capture table record");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_pass && unit_capture |-> !capture_loaded_r && !test_seen_r)
  else $error("boot: capture table record passed after another or after a test");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_pass && unit_test |-> capture_selection_ok(
      test_desc_t'(unit_record.payload), capture_table_r
  ))
  else $error("boot: test passed with capture entries out of the table or launch-on-shift slow");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      record_pass && unit_dump_buffer |-> !dump_loaded_r)
  else $error("boot: second dump buffer record passed");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      {1'b0, o_boot_config.dump.base} + {1'b0, o_boot_config.dump.size} <= {1'b1, AXI_ADDR_W'(0)}
          && 32'(o_boot_config.dump.limit) <= DUMP_LIMIT_MAX)
  else $error("boot: dump buffer configuration out of range");

  for (genvar entry = 0; entry < CAPTURE_ENTRIES; entry++) begin : g_capture_mask_check
    assert property (@(posedge i_clk) disable iff (!i_rst_n) o_capture_table[entry].mask != '0)
    else $error("boot: capture table entry without a pulse");
  end
`endif

endmodule
