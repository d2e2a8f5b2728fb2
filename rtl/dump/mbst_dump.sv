module mbst_dump #(
    parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS,
    parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input mbst_pkg::dump_config_t i_config,
    input logic i_ptr_reset,
    output logic [mbst_pkg::AXI_ADDR_W-1:0] o_ptr,
    output logic o_busy,
    output logic o_hung,
    output logic [mbst_pkg::DUMP_SEQ_W-1:0] o_next_seq,

    // scheduler
    input logic i_arm_valid,
    input logic [mbst_pkg::PART_W-1:0] i_arm_partition,
    input logic [mbst_pkg::PATTERN_W-1:0] i_arm_interval,
    input logic [NUM_PARTITIONS-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    output logic [NUM_PARTITIONS-1:0] o_pending,
    output mbst_pkg::dump_result_t [NUM_PARTITIONS-1:0] o_result,
    input logic i_end_request,
    output logic o_end_clear,

    // sequencers and response channels
    output logic [NUM_PARTITIONS-1:0] o_hold,
    input logic [NUM_PARTITIONS-1:0] i_held,
    input logic [NUM_PARTITIONS-1:0] i_channel_stop,
    output logic [mbst_pkg::PART_W-1:0] o_raw_select,
    input logic [NUM_PARTITIONS-1:0] i_raw_valid,
    input logic [NUM_CHAINS-1:0] i_raw_word,

    // AXI write channels
    output logic o_awvalid,
    input logic i_awready,
    output logic [mbst_pkg::AXI_ID_W-1:0] o_awid,
    output logic [mbst_pkg::AXI_ADDR_W-1:0] o_awaddr,
    output logic [7:0] o_awlen,
    output logic [2:0] o_awsize,
    output logic [1:0] o_awburst,
    output logic o_awlock,
    output logic [3:0] o_awcache,
    output logic [2:0] o_awprot,
    output logic o_wvalid,
    input logic i_wready,
    output logic [mbst_pkg::AXI_DATA_W-1:0] o_wdata,
    output logic [mbst_pkg::AXI_DATA_W/8-1:0] o_wstrb,
    output logic o_wlast,
    input logic i_bvalid,
    output logic o_bready,
    input logic [mbst_pkg::AXI_ID_W-1:0] i_bid,
    input logic [1:0] i_bresp,

    // faults
    output mbst_pkg::fault_vec_t o_fault_events
);

  import mbst_pkg::*;

  localparam int WORD_W = 2 * AXI_DATA_W;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WORD_LOG = $clog2(WORD_BYTES);
  localparam int FIFO_COUNT_W = $clog2(DUMP_FIFO_WORDS + 1);
  localparam int OUTSTANDING_W = $clog2(DUMP_MAX_OUTSTANDING + 1);
  localparam int BURST_WORDS = DUMP_BURST_BEATS / 2;
  localparam int UNADDRESSED_W = $clog2(DUMP_FIFO_WORDS + 1);
  localparam int SPAN_W = MAX_INTERVAL_LOG + 1;
  localparam int PRODUCT_W = DUMP_LIMIT_W + CHAIN_LEN_W;
  localparam int REGION_W = AXI_ADDR_W + 4;
  localparam int CAPACITY_W = AXI_ADDR_W - WORD_LOG;
  localparam int SLOT_LOG = $clog2(DUMP_SLOT_BYTES);
  localparam int SLOT_WORDS_LOG = $clog2(DUMP_SLOT_BYTES / WORD_BYTES);
  localparam int WRITTEN_W = 32;

  // Hold at 31 words, so that a strobe and the launch shift right behind it both still fit.
  localparam int HOLD_LEVEL = DUMP_FIFO_WORDS - 1;

  typedef enum logic [3:0] {
    PHASE_IDLE    = 4'd0,
    PHASE_SETUP   = 4'd1,
    PHASE_COUNT   = 4'd2,
    PHASE_SIZE    = 4'd3,
    PHASE_RESERVE = 4'd4,
    PHASE_OPEN    = 4'd5,
    PHASE_DATA    = 4'd6,
    PHASE_FINAL   = 4'd7,
    PHASE_HUNG    = 4'd8
  } phase_e;

  // arming and decision
  logic [NUM_PARTITIONS-1:0] armed_r;
  logic [NUM_PARTITIONS-1:0][PATTERN_W-1:0] arm_interval_r;
  logic [NUM_PARTITIONS-1:0] arm_now;
  logic [NUM_PARTITIONS-1:0] due;
  logic [PART_W-1:0] due_part;
  logic [PATTERN_W-1:0] due_interval;
  logic idle;
  logic take;
  logic full;
  logic [AXI_ADDR_W-1:0] offset;
  dump_result_t [NUM_PARTITIONS-1:0] result_r;
  logic [NUM_PARTITIONS-1:0] pending_r;
  logic [DUMP_SEQ_W-1:0] next_seq_r;
  logic [AXI_ADDR_W-1:0] ptr_r;

  // dump in progress
  phase_e phase_r;
  logic [PART_W-1:0] part_r;
  logic [DUMP_SEQ_W-1:0] seq_r;
  logic [ENTRY_W-1:0] entry_r;
  logic [CHAIN_LEN_W-1:0] chain_length_r;
  logic [INTERVAL_LOG_W-1:0] interval_log_r;
  logic [PATTERN_W-1:0] interval_r;
  logic [PATTERN_W-1:0] total_r;
  logic [PATTERN_W-1:0] first_r;
  logic [AXI_ADDR_W-1:0] offset_r;
  logic [AXI_ADDR_W-1:0] avail_r;
  logic [AXI_ADDR_W-1:0] region_addr_r;
  logic [AXI_ADDR_W-1:0] data_addr_r;
  logic [AXI_ADDR_W-1:0] length_r;
  logic limit_cut_r;
  logic clipped_r;
  logic incomplete_r;
  logic bus_error_r;
  logic header_sent_r;
  logic header_final_r;
  dump_status_e final_status_r;

  // pattern count and region length
  logic [PATTERN_W-1:0] rest;
  logic [PATTERN_W-1:0] span;
  logic [PATTERN_W-1:0] natural;
  logic [PATTERN_W-1:0] covered;
  logic [PRODUCT_W-1:0] product_r;
  logic [PRODUCT_W-1:0] multiplicand_r;
  logic [CHAIN_LEN_W-1:0] multiplier_r;
  logic [REGION_W-1:0] bytes_r;
  logic clipped;
  logic [AXI_ADDR_W-1:0] length;

  // word capture
  logic ready_r;
  logic taking_r;
  logic taking;
  logic words_done;
  logic [CHAIN_LEN_W-1:0] word_index_r;
  logic [PATTERN_W-1:0] skip_left_r;
  logic [DUMP_LIMIT_W-1:0] patterns_left_r;
  logic [CAPACITY_W-1:0] capacity_left_r;
  logic raw_valid;
  logic word_last;
  logic capture;
  logic capture_finishes;
  logic [UNADDRESSED_W-1:0] unaddressed_r;

  // hold and timeouts
  logic hold_active;
  logic held;
  logic hold_expiry;
  logic [DUMP_TIMEOUT_W-1:0] held_count_r;
  logic waiting_axi;
  logic waiting;
  logic wait_expiry;
  logic [DUMP_TIMEOUT_W-1:0] wait_count_r;
  logic [DUMP_TIMEOUT_W-1:0] end_count_r;
  logic run_stop;
  logic fault_r;

  // sent words
  logic [WRITTEN_W-1:0] words_written_r;
  logic [PATTERN_W-1:0] patterns_written_r;
  logic [CHAIN_LEN_W-1:0] sent_index_r;

  // write engine and FIFO
  logic issue_open;
  logic issue_data;
  logic issue_final;
  logic issue;
  logic [AXI_ADDR_W-1:0] issue_addr;
  logic [3:0] issue_len;
  logic [UNADDRESSED_W-1:0] issue_words;
  logic issue_ready;
  logic [OUTSTANDING_W-1:0] outstanding;
  logic [DUMP_HEADER_BEATS-1:0][AXI_DATA_W-1:0] header;
  dump_status_e header_status;
  dump_status_e final_status;
  logic fifo_valid;
  logic fifo_pop;
  logic [WORD_W-1:0] fifo_data;
  logic [FIFO_COUNT_W-1:0] fifo_count;
  logic word_sent;
  logic response;
  logic response_error;
  logic unused_inputs;

  assign unused_inputs = ^{
    i_bid,
    i_start.online,
    i_start.desc.fields.lbist.reserved,
    i_start.desc.fields.lbist.capture_count,
    i_start.desc.fields.lbist.capture_first,
    i_start.desc.fields.lbist.at_speed,
    i_start.desc.fields.lbist.reserved_capture,
    i_start.desc.fields.lbist.sig_base,
    i_start.desc.fields.lbist.seed,
    i_start.desc.common.reserved_seed,
    i_start.desc.common.seed_base,
    i_start.desc.common.watchdog,
    i_start.desc.common.weight,
    i_start.desc.common.reserved_low,
    i_start.desc.common.retry,
    i_start.desc.common.online,
    i_start.desc.common.offline,
    i_start.desc.common.target,
    i_start.desc.common.kind
  };

  // dump decision at a start of the second run
  always_comb begin
    due_part = '0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      arm_now[p] = i_arm_valid && (i_arm_partition == PART_W'(p));
      due[p] = i_start_valid[p] && i_start.run && i_start.desc.common.dump &&
               (armed_r[p] || arm_now[p]);
    end
    for (int p = NUM_PARTITIONS - 1; p >= 0; p--) begin
      if (due[p]) begin
        due_part = PART_W'(p);
      end
    end
  end

  assign due_interval = arm_now[due_part] ? i_arm_interval : arm_interval_r[due_part];
  assign idle = phase_r == PHASE_IDLE;
  assign take = (due != '0) && (i_config.size != '0) && idle;
  assign offset = i_ptr_reset ? '0 : ptr_r;
  assign full = offset >= i_config.size;

  // pattern count C and the region length
  assign rest = (total_r > first_r) ? total_r - first_r : '0;
  assign span = PATTERN_W'(SPAN_W'(1) << interval_log_r);
  assign natural = (rest < span) ? rest : span;
  assign covered = (PATTERN_W'(i_config.limit) < natural) ? PATTERN_W'(i_config.limit) : natural;
  assign clipped = bytes_r > REGION_W'(avail_r);
  assign length = clipped ? avail_r : AXI_ADDR_W'(bytes_r);

  // word capture
  assign words_done = ready_r && ((patterns_left_r == '0) || (capacity_left_r == '0));
  assign taking = taking_r && !words_done;
  assign raw_valid = taking && ready_r && i_raw_valid[part_r];
  assign word_last = word_index_r == chain_length_r - 1'b1;
  assign capture = raw_valid && (skip_left_r == '0);
  assign capture_finishes = capture && ((word_last && (patterns_left_r == DUMP_LIMIT_W'(1))) ||
                                        (capacity_left_r == CAPACITY_W'(1)));
  assign run_stop = taking && i_channel_stop[part_r];

  // hold of the dumping sequencer, from registers only
  assign hold_active = taking && (fifo_count >= FIFO_COUNT_W'(HOLD_LEVEL));
  assign held = hold_active && i_held[part_r];
  assign hold_expiry = held && (held_count_r >= i_config.timeout);

  // slave wait
  assign waiting = (phase_r inside {PHASE_OPEN, PHASE_DATA, PHASE_FINAL}) && waiting_axi;
  assign wait_expiry = waiting && (wait_count_r >= i_config.timeout);

  // final status, by priority
  always_comb begin
    if (bus_error_r) begin
      final_status = DUMP_BUS_ERROR;
    end else if (incomplete_r) begin
      final_status = DUMP_INCOMPLETE;
    end else if (limit_cut_r || clipped_r) begin
      final_status = DUMP_TRUNCATED;
    end else begin
      final_status = DUMP_COMPLETE;
    end
  end

  // burst requests
  assign issue_words = (unaddressed_r >= UNADDRESSED_W'(BURST_WORDS)) ?
                       UNADDRESSED_W'(BURST_WORDS) : unaddressed_r;
  assign issue_open = (phase_r == PHASE_OPEN) && !header_sent_r && issue_ready && !wait_expiry;
  assign issue_data = (phase_r == PHASE_DATA) && issue_ready && !bus_error_r && !response_error &&
                      !wait_expiry && ((unaddressed_r >= UNADDRESSED_W'(BURST_WORDS)) ||
                                       (!taking && (unaddressed_r != '0)));
  assign issue_final = (phase_r == PHASE_DATA) && !taking && !issue_data && !response_error &&
                       (bus_error_r || (unaddressed_r == '0)) && (outstanding == '0) &&
                       !wait_expiry;
  assign issue = issue_open || issue_data || issue_final;
  assign issue_addr = issue_data ? data_addr_r : region_addr_r;
  assign issue_len = issue_data ? 4'(2 * issue_words - 1) : 4'(DUMP_HEADER_BEATS - 1);

  // header beats
  assign header_status = header_final_r ? final_status_r : DUMP_OPEN;
  assign header[0] = {
    4'b0, 4'(part_r), 1'b0, 7'(entry_r), 5'b0, header_status, 8'(seq_r), DUMP_MAGIC
  };
  assign header[1] = {17'b0, 5'(interval_log_r), 10'(chain_length_r), 32'(length_r)};
  assign header[2] = {16'b0, header_final_r ? 24'(patterns_written_r) : 24'b0, 24'(first_r)};
  assign header[3] = {header_final_r ? 32'(words_written_r) : 32'b0, 8'b0, 24'(interval_r)};

  // decision, arming, results and the pointer
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      armed_r <= '0;
      arm_interval_r <= '0;
      result_r <= '0;
      pending_r <= '0;
      next_seq_r <= '0;
      ptr_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (i_start_valid[p]) begin
          armed_r[p]  <= 1'b0;
          result_r[p] <= '{seq: '0, status: DUMP_NONE};
        end else if (arm_now[p]) begin
          armed_r[p] <= 1'b1;
          arm_interval_r[p] <= i_arm_interval;
        end

        if (due[p] && (i_config.size != '0)) begin
          if (phase_r == PHASE_HUNG) begin
            result_r[p].status <= DUMP_HUNG;
          end else if (!idle || (PART_W'(p) != due_part)) begin
            result_r[p].status <= DUMP_BUSY;
          end else begin
            result_r[p] <= '{
                seq: DUMP_RECORD_SEQ_W'(next_seq_r),
                status: full ? DUMP_TRUNCATED : DUMP_OPEN
            };
            pending_r[p] <= !full;
          end
        end
      end

      if (take) begin
        next_seq_r <= next_seq_r + 1'b1;
      end

      // end of a dump
      if (wait_expiry) begin
        result_r[part_r].status <= DUMP_INCOMPLETE;
        pending_r[part_r] <= 1'b0;
      end else if ((phase_r == PHASE_FINAL) && response) begin
        result_r[part_r].status <= response_error ? DUMP_BUS_ERROR : final_status_r;
        pending_r[part_r] <= 1'b0;
      end

      if (phase_r == PHASE_RESERVE) begin
        ptr_r <= offset_r + length;
      end else if (i_ptr_reset) begin
        ptr_r <= '0;
      end
    end
  end

  // dump control
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      phase_r <= PHASE_IDLE;
      part_r <= '0;
      seq_r <= '0;
      entry_r <= '0;
      chain_length_r <= '0;
      interval_log_r <= '0;
      interval_r <= '0;
      total_r <= '0;
      first_r <= '0;
      offset_r <= '0;
      avail_r <= '0;
      region_addr_r <= '0;
      data_addr_r <= '0;
      length_r <= '0;
      limit_cut_r <= 1'b0;
      clipped_r <= 1'b0;
      incomplete_r <= 1'b0;
      bus_error_r <= 1'b0;
      header_sent_r <= 1'b0;
      header_final_r <= 1'b0;
      final_status_r <= DUMP_NONE;
      product_r <= '0;
      multiplicand_r <= '0;
      multiplier_r <= '0;
      bytes_r <= '0;
      ready_r <= 1'b0;
      taking_r <= 1'b0;
      word_index_r <= '0;
      skip_left_r <= '0;
      patterns_left_r <= '0;
      capacity_left_r <= '0;
      unaddressed_r <= '0;
      held_count_r <= '0;
      wait_count_r <= '0;
      end_count_r <= '0;
      fault_r <= 1'b0;
      words_written_r <= '0;
      patterns_written_r <= '0;
      sent_index_r <= '0;
    end else begin
      fault_r <= response_error || hold_expiry || wait_expiry;

      case (phase_r)
        PHASE_IDLE: begin
          if (take && !full) begin
            phase_r <= PHASE_SETUP;
            part_r <= due_part;
            seq_r <= next_seq_r;
            entry_r <= i_start.entry;
            chain_length_r <= i_start.desc.fields.lbist.chain_length;
            interval_log_r <= i_start.desc.fields.lbist.interval_log;
            interval_r <= due_interval;
            total_r <= lbist_total_patterns(i_start.desc);
            offset_r <= offset;
            incomplete_r <= 1'b0;
            bus_error_r <= 1'b0;
            header_sent_r <= 1'b0;
            header_final_r <= 1'b0;
            ready_r <= 1'b0;
            taking_r <= 1'b1;
            word_index_r <= '0;
            words_written_r <= '0;
            patterns_written_r <= '0;
            sent_index_r <= '0;
          end
        end

        // first pattern F and the room left in the buffer
        PHASE_SETUP: begin
          first_r <= interval_r << interval_log_r;
          skip_left_r <= interval_r << interval_log_r;
          avail_r <= i_config.size - offset_r;
          region_addr_r <= i_config.base + offset_r;
          phase_r <= PHASE_COUNT;
        end

        // pattern count C and the word capacity of the region
        PHASE_COUNT: begin
          capacity_left_r <= CAPACITY_W'((avail_r - AXI_ADDR_W'(DUMP_SLOT_BYTES)) >> WORD_LOG);
          limit_cut_r <= PATTERN_W'(i_config.limit) < natural;
          patterns_left_r <= DUMP_LIMIT_W'(covered);
          multiplicand_r <= PRODUCT_W'(covered);
          multiplier_r <= chain_length_r;
          product_r <= '0;
          ready_r <= taking_r;
          phase_r <= PHASE_SIZE;
        end

        // C times L by shift and add, one multiplier bit a cycle
        PHASE_SIZE: begin
          if (multiplier_r != '0) begin
            if (multiplier_r[0]) begin
              product_r <= product_r + multiplicand_r;
            end
            multiplicand_r <= multiplicand_r << 1;
            multiplier_r   <= multiplier_r >> 1;
          end else begin
            bytes_r <= REGION_W'(DUMP_SLOT_BYTES) +
                       (((REGION_W'(product_r) + REGION_W'(BURST_WORDS - 1)) >> SLOT_WORDS_LOG) << SLOT_LOG);
            phase_r <= PHASE_RESERVE;
          end
        end

        PHASE_RESERVE: begin
          length_r <= length;
          clipped_r <= clipped;
          data_addr_r <= region_addr_r + AXI_ADDR_W'(DUMP_SLOT_BYTES);
          phase_r <= PHASE_OPEN;
        end

        PHASE_OPEN: begin
          if (issue_open) begin
            header_sent_r <= 1'b1;
          end
          if (response) begin
            phase_r <= PHASE_DATA;
          end
        end

        PHASE_DATA: begin
          if (issue_data) begin
            data_addr_r <= data_addr_r + AXI_ADDR_W'(DUMP_SLOT_BYTES);
          end
          if (issue_final) begin
            header_final_r <= 1'b1;
            final_status_r <= final_status;
            phase_r <= PHASE_FINAL;
          end
        end

        PHASE_FINAL: begin
          if (response) begin
            phase_r <= PHASE_IDLE;
          end
        end

        PHASE_HUNG: begin
          if (outstanding == '0) begin
            phase_r <= PHASE_IDLE;
          end
        end

        default: begin
          phase_r <= PHASE_IDLE;
        end
      endcase

      // word capture
      if (raw_valid) begin
        word_index_r <= word_last ? '0 : word_index_r + 1'b1;
        if (word_last && (skip_left_r != '0)) begin
          skip_left_r <= skip_left_r - 1'b1;
        end
      end
      if (capture) begin
        capacity_left_r <= capacity_left_r - 1'b1;
        if (word_last) begin
          patterns_left_r <= patterns_left_r - 1'b1;
        end
      end
      if (take) begin
        unaddressed_r <= '0;
      end else begin
        unaddressed_r <= unaddressed_r + UNADDRESSED_W'(capture) - (issue_data ? issue_words : '0);
      end

      // The end of taking clears ready_r too, so that the counters of this dump cannot end the
      // next one in its decision cycle.
      if (words_done) begin
        taking_r <= 1'b0;
        ready_r  <= 1'b0;
      end
      if (run_stop && !capture_finishes) begin
        taking_r <= 1'b0;
        ready_r <= 1'b0;
        incomplete_r <= 1'b1;
      end
      if (hold_expiry) begin
        taking_r <= 1'b0;
        ready_r <= 1'b0;
        incomplete_r <= 1'b1;
      end
      if (response_error && (phase_r != PHASE_HUNG)) begin
        taking_r <= 1'b0;
        ready_r <= 1'b0;
        bus_error_r <= 1'b1;
      end
      if (wait_expiry) begin
        taking_r <= 1'b0;
        ready_r  <= 1'b0;
        phase_r  <= PHASE_HUNG;
      end

      // consecutive held and waiting cycles
      if (held && !hold_expiry) begin
        held_count_r <= held_count_r + 1'b1;
      end else begin
        held_count_r <= '0;
      end
      if (waiting && !wait_expiry) begin
        wait_count_r <= wait_count_r + 1'b1;
      end else begin
        wait_count_r <= '0;
      end
      if (!i_end_request) begin
        end_count_r <= '0;
      end else if ((outstanding != '0) && (end_count_r < i_config.timeout)) begin
        end_count_r <= end_count_r + 1'b1;
      end

      // words and whole patterns sent
      if (word_sent) begin
        words_written_r <= words_written_r + 1'b1;
        if (sent_index_r == chain_length_r - 1'b1) begin
          sent_index_r <= '0;
          patterns_written_r <= patterns_written_r + 1'b1;
        end else begin
          sent_index_r <= sent_index_r + 1'b1;
        end
      end
    end
  end

  mbst_dump_fifo #(
      .WIDTH(WORD_W),
      .DEPTH(DUMP_FIFO_WORDS)
  ) u_fifo (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_flush(take),
      .i_push (capture),
      .i_data (WORD_W'(i_raw_word)),
      .o_valid(fifo_valid),
      .i_pop  (fifo_pop),
      .o_data (fifo_data),
      .o_count(fifo_count)
  );

  mbst_dump_axi u_axi (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_issue(issue),
      .i_issue_addr(issue_addr),
      .i_issue_len(issue_len),
      .i_issue_header(!issue_data),
      .o_issue_ready(issue_ready),
      .o_outstanding(outstanding),
      .i_header(header),
      .i_fifo_valid(fifo_valid),
      .i_fifo_data(fifo_data),
      .o_fifo_pop(fifo_pop),
      .o_word_sent(word_sent),
      .o_response(response),
      .o_response_error(response_error),
      .o_waiting(waiting_axi),
      .o_awvalid(o_awvalid),
      .i_awready(i_awready),
      .o_awaddr(o_awaddr),
      .o_awlen(o_awlen),
      .o_wvalid(o_wvalid),
      .i_wready(i_wready),
      .o_wdata(o_wdata),
      .o_wlast(o_wlast),
      .i_bvalid(i_bvalid),
      .o_bready(o_bready),
      .i_bresp(i_bresp)
  );

  // outputs
  assign o_ptr = ptr_r;
  assign o_busy = !idle;
  assign o_hung = phase_r == PHASE_HUNG;
  assign o_next_seq = next_seq_r;
  assign o_pending = pending_r;
  assign o_result = result_r;
  assign o_end_clear = (outstanding == '0) || (end_count_r >= i_config.timeout);
  assign o_hold = hold_active ? NUM_PARTITIONS'(1) << part_r : '0;
  assign o_raw_select = part_r;
  assign o_awid = '0;
  assign o_awsize = 3'($clog2(AXI_DATA_W / 8));
  assign o_awburst = 2'b01;
  assign o_awlock = 1'b0;
  assign o_awcache = '0;
  assign o_awprot = '0;
  assign o_wstrb = '1;

  always_comb begin
    o_fault_events = '0;
    o_fault_events[FAULT_DUMP] = fault_r;
  end

  // parameter checks
  if (NUM_CHAINS > WORD_W) begin : g_chains_check
    $error("mbst_dump: NUM_CHAINS must be at most twice the AXI data width");
  end

`ifndef SYNTHESIS
  default clocking assert_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n);

  logic [DUMP_TIMEOUT_W+1:0] check_held_r;
  logic [4:0] check_since_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      check_held_r  <= '0;
      check_since_r <= '0;
    end else begin
      if ((o_hold & i_held) != '0) begin
        check_held_r <= check_held_r + 1'b1;
      end else begin
        check_held_r <= '0;
      end
      if (take) begin
        check_since_r <= '0;
      end else if (check_since_r != '1) begin
        check_since_r <= check_since_r + 1'b1;
      end
    end
  end

  // hold only to the dumping partition, and every hold ends within the timeout
  assert property ($onehot0(o_hold));
  assert property (o_hold != '0 |-> o_hold[part_r] && !idle && (phase_r != PHASE_HUNG));
  assert property (32'(check_held_r) <= 32'(i_config.timeout) + 1);

  // a start that takes a dump sees a legal test
  assert property ($onehot0(i_start_valid));
  assert property (take && !full |-> i_start.desc.fields.lbist.chain_length != '0);
  assert property (take && !full |-> 32'(i_start.desc.fields.lbist.interval_log) <= MAX_INTERVAL_LOG);
  assert property (!idle && (phase_r != PHASE_HUNG) |-> !i_start_valid[part_r]);

  // the counters are set before the first word of the run
  assert property (i_raw_valid[part_r] && taking_r |-> ready_r);
  assert property (i_ptr_reset |-> idle);

  // region reserved within 16 cycles of the start, and bursts
  assert property (phase_r == PHASE_RESERVE |-> check_since_r <= 5'd14);
  assert property (phase_r == PHASE_RESERVE |-> 33'(offset_r) + 33'(length) <= 33'(i_config.size));
  assert property (phase_r == PHASE_RESERVE |-> length[SLOT_LOG-1:0] == '0);
  assert property (issue_data |-> header_sent_r && !header_final_r);
  assert property (issue_data |->
    (32'(issue_addr) - 32'(region_addr_r)) + 32'(issue_words) * WORD_BYTES <= 32'(length_r));
  assert property (unaddressed_r <= UNADDRESSED_W'(fifo_count));
  assert property (outstanding <= OUTSTANDING_W'(DUMP_MAX_OUTSTANDING));
`endif

endmodule
