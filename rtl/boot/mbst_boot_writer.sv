module mbst_boot_writer
  import mbst_pkg::*;
#(
    parameter bit OSC_EN = 1'b1,
    parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
    parameter int RECORD_SLOTS = 8
) (
    input  logic                                         i_clk,
    input  logic                                         i_rst_n,
    input  logic                                         i_push,
    input  logic         [     8*RECORD_BYTES-CRC_W-1:0] i_push_record,
    output logic                                         o_pop,
    input  logic                                         i_fallback_start,
    output logic                                         o_fallback_done,
    output logic                                         o_idle,
    output logic         [                    ENTRY_W:0] o_tests_written,
    output logic                                         o_sched_write,
    output logic         [                  ENTRY_W-1:0] o_sched_write_index,
    output test_desc_t                                   o_sched_write_desc,
    output logic                                         o_sig_write,
    output logic         [               SIG_ADDR_W-1:0] o_sig_write_addr,
    output logic         [                   MISR_W-1:0] o_sig_write_data,
    output logic                                         o_ucode_write,
    output logic         [             UCODE_ADDR_W-1:0] o_ucode_write_addr,
    output march_instr_t                                 o_ucode_write_data,
    output logic                                         o_xmask_write,
    output logic         [                   PART_W-1:0] o_xmask_write_partition,
    output logic         [               NUM_CHAINS-1:0] o_xmask_write_data,
    output logic                                         o_range_write,
    output logic         [              RANGE_IDX_W-1:0] o_range_write_index,
    output range_entry_t                                 o_range_write_data,
    output logic                                         o_trim_table_write,
    output logic         [TRIM_TABLE_ENTRIES*TEMP_W-1:0] o_trim_table_data,
    output logic                                         o_seed_write,
    output logic         [              SEED_ADDR_W-1:0] o_seed_write_addr,
    output logic         [                   PRPG_W-1:0] o_seed_write_data
);

  localparam int STORED_W = 8 * RECORD_BYTES - CRC_W;
  localparam int SLOT_ADDR_W = $clog2(RECORD_SLOTS);
  localparam int SLOT_COUNT_W = $clog2(RECORD_SLOTS + 1);
  localparam int LEFT_W = 4;
  localparam int WORD_W = 64;
  localparam int FALLBACK_W = $clog2(NUM_GROUPS + 1);
  localparam int FALLBACK_ENTRIES = NUM_GROUPS + (OSC_EN ? 1 : 0);
  localparam int ADDR_W = (SEED_ADDR_W > 8) ? SEED_ADDR_W : 8;

  // record slots
  // Records that passed their checks wait here because a record of several
  // table words is written slower than the flash delivers it. The fetch only
  // asks for a burst when its records have a free slot, so no beat is ever
  // held back on the read data channel.
  logic [ SLOT_ADDR_W-1:0] write_slot_r;
  logic [ SLOT_ADDR_W-1:0] read_slot_r;
  logic [SLOT_COUNT_W-1:0] used_slots_r;
  logic                    read_issue;
  logic                    read_pending_r;
  logic [    STORED_W-1:0] slot_rdata;

  mbst_ram_1r1w #(
      .WIDTH(STORED_W),
      .DEPTH(RECORD_SLOTS)
  ) u_slots (
      .i_clk  (i_clk),
      .i_we   (i_push),
      .i_waddr(write_slot_r),
      .i_wdata(i_push_record),
      .i_re   (read_issue),
      .i_raddr(read_slot_r),
      .o_rdata(slot_rdata)
  );

  // current record
  logic                          current_valid_r;
  logic          [   LEFT_W-1:0] current_left_r;
  record_type_e                  current_kind_r;
  logic          [   ADDR_W-1:0] current_addr_r;
  logic          [PAYLOAD_W-1:0] current_payload_r;
  flash_record_t                 loaded;

  assign loaded = flash_record_t'({{CRC_W{1'b0}}, slot_rdata});

  // the crc is not stored
  logic unused_loaded_fields;

  assign unused_loaded_fields = ^{loaded.crc, loaded.reserved};

  // A read is issued only when the record it returns can be loaded the cycle
  // after, that is when the current record has at most two writes left.
  assign read_issue = (used_slots_r != '0) && !read_pending_r && (current_left_r <= LEFT_W'(2));

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_slot_r   <= '0;
      read_slot_r    <= '0;
      used_slots_r   <= '0;
      read_pending_r <= 1'b0;
    end else begin
      if (i_push) begin
        write_slot_r <= write_slot_r + SLOT_ADDR_W'(1);
      end
      if (read_issue) begin
        read_slot_r <= read_slot_r + SLOT_ADDR_W'(1);
      end
      used_slots_r   <= used_slots_r + SLOT_COUNT_W'(i_push) - SLOT_COUNT_W'(read_issue);
      read_pending_r <= read_issue;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      current_valid_r <= 1'b0;
      current_left_r  <= '0;
    end else if (read_pending_r) begin
      current_valid_r <= 1'b1;
      case (loaded.kind)
        RECORD_SIGNATURES, RECORD_MICROCODE, RECORD_RANGE_MASK, RECORD_SEED_BLOCK:
        current_left_r <= LEFT_W'(loaded.count);
        default: current_left_r <= LEFT_W'(1);
      endcase
    end else if (current_valid_r) begin
      current_valid_r <= current_left_r != LEFT_W'(1);
      current_left_r  <= current_left_r - LEFT_W'(1);
    end
  end

  always_ff @(posedge i_clk) begin
    if (read_pending_r) begin
      current_kind_r    <= loaded.kind;
      current_payload_r <= loaded.payload;

      // seed block i starts at seed 3i
      if (loaded.kind == RECORD_SEED_BLOCK) begin
        current_addr_r <= (ADDR_W'(loaded.index) << 1) + ADDR_W'(loaded.index);
      end else begin
        current_addr_r <= ADDR_W'(loaded.index);
      end
    end else if (current_valid_r) begin
      current_addr_r <= current_addr_r + ADDR_W'(1);
      if (current_kind_r == RECORD_MICROCODE) begin
        current_payload_r <= current_payload_r >> INSTR_W;
      end else begin
        current_payload_r <= current_payload_r >> WORD_W;
      end
    end
  end

  // fallback sequence
  logic                        fallback_active_r;
  logic       [FALLBACK_W-1:0] fallback_index_r;
  logic                        fallback_done_r;
  test_desc_t                  fallback_desc;
  logic                        fallback_last;

  mbst_boot_fallback #(
      .OSC_EN        (OSC_EN),
      .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH)
  ) u_fallback (
      .i_index(fallback_index_r),
      .o_desc (fallback_desc)
  );

  assign fallback_last = 32'(fallback_index_r) == FALLBACK_ENTRIES - 1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      fallback_active_r <= 1'b0;
      fallback_index_r  <= '0;
      fallback_done_r   <= 1'b0;
    end else begin
      fallback_done_r <= fallback_active_r && fallback_last;
      if (i_fallback_start) begin
        fallback_active_r <= 1'b1;
        fallback_index_r  <= '0;
      end else if (fallback_active_r) begin
        fallback_active_r <= !fallback_last;
        fallback_index_r  <= fallback_index_r + FALLBACK_W'(1);
      end
    end
  end

  // table write ports
  logic                 sched_write_r;
  logic                 sig_write_r;
  logic                 ucode_write_r;
  logic                 xmask_write_r;
  logic                 range_write_r;
  logic                 trim_table_write_r;
  logic                 seed_write_r;
  logic [   ADDR_W-1:0] write_addr_r;
  logic [PAYLOAD_W-1:0] write_data_r;
  logic [    ENTRY_W:0] tests_written_r;
  logic                 record_write;

  assign record_write = current_valid_r && !fallback_active_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      sched_write_r      <= 1'b0;
      sig_write_r        <= 1'b0;
      ucode_write_r      <= 1'b0;
      xmask_write_r      <= 1'b0;
      range_write_r      <= 1'b0;
      trim_table_write_r <= 1'b0;
      seed_write_r       <= 1'b0;
      tests_written_r    <= '0;
    end else begin
      sched_write_r      <= fallback_active_r || (record_write && (current_kind_r == RECORD_TEST));
      sig_write_r        <= record_write && (current_kind_r == RECORD_SIGNATURES);
      ucode_write_r      <= record_write && (current_kind_r == RECORD_MICROCODE);
      xmask_write_r      <= record_write && (current_kind_r == RECORD_XMASK);
      range_write_r      <= record_write && (current_kind_r == RECORD_RANGE_MASK);
      trim_table_write_r <= record_write && (current_kind_r == RECORD_TRIM_TABLE);
      seed_write_r       <= record_write && (current_kind_r == RECORD_SEED_BLOCK);
      if (record_write && (current_kind_r == RECORD_TEST)) begin
        tests_written_r <= tests_written_r + (ENTRY_W + 1)'(1);
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (fallback_active_r) begin
      write_addr_r <= ADDR_W'(fallback_index_r);
      write_data_r <= fallback_desc;
    end else if (current_valid_r) begin
      write_addr_r <= (current_kind_r == RECORD_TEST) ? ADDR_W'(tests_written_r) : current_addr_r;
      write_data_r <= current_payload_r;
    end
  end

  assign o_pop = read_issue;
  assign o_fallback_done = fallback_done_r;
  assign o_idle = (used_slots_r == '0) && !read_pending_r && !current_valid_r && !fallback_active_r;
  assign o_tests_written = tests_written_r;

  assign o_sched_write = sched_write_r;
  assign o_sched_write_index = write_addr_r[ENTRY_W-1:0];
  assign o_sched_write_desc = test_desc_t'(write_data_r);
  assign o_sig_write = sig_write_r;
  assign o_sig_write_addr = write_addr_r[SIG_ADDR_W-1:0];
  assign o_sig_write_data = write_data_r[MISR_W-1:0];
  assign o_ucode_write = ucode_write_r;
  assign o_ucode_write_addr = write_addr_r[UCODE_ADDR_W-1:0];
  assign o_ucode_write_data = march_instr_t'(write_data_r[INSTR_W-1:0]);
  assign o_xmask_write = xmask_write_r;
  assign o_xmask_write_partition = write_addr_r[PART_W-1:0];
  assign o_xmask_write_data = write_data_r[NUM_CHAINS-1:0];
  assign o_range_write = range_write_r;
  assign o_range_write_index = write_addr_r[RANGE_IDX_W-1:0];
  assign o_range_write_data = range_entry_t'(write_data_r[$bits(range_entry_t)-1:0]);
  assign o_trim_table_write = trim_table_write_r;
  assign o_trim_table_data = write_data_r[TRIM_TABLE_ENTRIES*TEMP_W-1:0];
  assign o_seed_write = seed_write_r;
  assign o_seed_write_addr = write_addr_r[SEED_ADDR_W-1:0];
  assign o_seed_write_data = write_data_r[PRPG_W-1:0];

`ifndef SYNTHESIS
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_push |-> 32'(used_slots_r) < RECORD_SLOTS)
  else $error("writer: record pushed into a full slot store");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r && current_valid_r |-> current_left_r == LEFT_W'(1))
  else $error("writer: record loaded over one with writes left");

  assert property (@(posedge i_clk) disable iff (!i_rst_n)
      read_pending_r |-> (loaded.kind == RECORD_TEST) || (loaded.kind == RECORD_XMASK)
          || (loaded.kind == RECORD_TRIM_TABLE) || ((loaded.count != '0) && (loaded.count <= 8'd3))
          || ((loaded.kind == RECORD_MICROCODE) && (loaded.count == 8'd4)))
  else $error("writer: stored record with a write count out of range");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_fallback_start |-> o_idle && !i_push)
  else $error("writer: fallback started with records still queued");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) $onehot0(
      {
        sched_write_r,
        sig_write_r,
        ucode_write_r,
        xmask_write_r,
        range_write_r,
        trim_table_write_r,
        seed_write_r
      }
  ))
  else $error("writer: two table writes in one cycle");

  assert property (@(posedge i_clk) disable iff (!i_rst_n) sched_write_r && !$past(
      fallback_active_r
  ) |-> 32'(write_addr_r) < MAX_ENTRIES)
  else $error("writer: schedule entry out of range");
`endif

endmodule
