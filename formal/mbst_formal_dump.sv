module mbst_formal_dump #(
    parameter int NUM_PARTITIONS = 2,
    parameter int NUM_CHAINS = 8,
    parameter bit NARROW_ENV = 1'b0,
    parameter bit ORDER_CHECKS = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,

    // registers
    input mbst_pkg::dump_config_t i_config,
    input logic i_ptr_reset,

    // scheduler
    input logic i_arm_valid,
    input logic [mbst_pkg::PART_W-1:0] i_arm_partition,
    input logic [mbst_pkg::PATTERN_W-1:0] i_arm_interval,
    input logic [NUM_PARTITIONS-1:0] i_start_valid,
    input mbst_pkg::slot_start_t i_start,
    input logic i_end_request,

    // sequencers and response channels
    input logic [NUM_PARTITIONS-1:0] i_shift,
    input logic [NUM_PARTITIONS-1:0] i_held,
    input logic [NUM_PARTITIONS-1:0] i_channel_stop,
    input logic [NUM_PARTITIONS-1:0] i_raw_valid,
    input logic [NUM_CHAINS-1:0] i_raw_word,

    // AXI slave
    input logic i_awready,
    input logic i_wready,
    input logic i_bvalid,
    input logic [mbst_pkg::AXI_ID_W-1:0] i_bid,
    input logic [1:0] i_bresp,

    // tracked word
    input logic i_pick
);

  import mbst_pkg::*;

  localparam int FIFO_COUNT_W = $clog2(DUMP_FIFO_WORDS + 1);
  localparam int BURST_W = 4;
  localparam int LOG_DEPTH = 8;
  localparam int AGE_W = DUMP_TIMEOUT_W + 1;
  localparam logic [AGE_W-1:0] AGE_MAX = '1;
  localparam int PAGE_BYTES = 4096;
  localparam int BEAT_BYTES = AXI_DATA_W / 8;
  localparam logic [3:0] PHASE_FINAL = 4'd7;

  logic [AXI_ADDR_W-1:0] ptr;
  logic busy;
  logic hung;
  logic [DUMP_SEQ_W-1:0] next_seq;
  logic [NUM_PARTITIONS-1:0] pending;
  dump_result_t [NUM_PARTITIONS-1:0] result;
  logic end_clear;
  logic [NUM_PARTITIONS-1:0] hold;
  logic [PART_W-1:0] raw_select;
  logic awvalid;
  logic [AXI_ID_W-1:0] awid;
  logic [AXI_ADDR_W-1:0] awaddr;
  logic [7:0] awlen;
  logic [2:0] awsize;
  logic [1:0] awburst;
  logic awlock;
  logic [3:0] awcache;
  logic [2:0] awprot;
  logic wvalid;
  logic [AXI_DATA_W-1:0] wdata;
  logic [AXI_DATA_W/8-1:0] wstrb;
  logic wlast;
  logic bready;
  fault_vec_t fault_events;
  logic unused_outputs;

  assign unused_outputs = ^{ptr, next_seq, result, raw_select, fault_events};

  mbst_dump #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .NUM_CHAINS(NUM_CHAINS)
  ) u_dut (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_config(i_config),
      .i_ptr_reset(i_ptr_reset),
      .o_ptr(ptr),
      .o_busy(busy),
      .o_hung(hung),
      .o_next_seq(next_seq),
      .i_arm_valid(i_arm_valid),
      .i_arm_partition(i_arm_partition),
      .i_arm_interval(i_arm_interval),
      .i_start_valid(i_start_valid),
      .i_start(i_start),
      .o_pending(pending),
      .o_result(result),
      .i_end_request(i_end_request),
      .o_end_clear(end_clear),
      .o_hold(hold),
      .i_held(i_held),
      .i_channel_stop(i_channel_stop),
      .o_raw_select(raw_select),
      .i_raw_valid(i_raw_valid),
      .i_raw_word(i_raw_word),
      .o_awvalid(awvalid),
      .i_awready(i_awready),
      .o_awid(awid),
      .o_awaddr(awaddr),
      .o_awlen(awlen),
      .o_awsize(awsize),
      .o_awburst(awburst),
      .o_awlock(awlock),
      .o_awcache(awcache),
      .o_awprot(awprot),
      .o_wvalid(wvalid),
      .i_wready(i_wready),
      .o_wdata(wdata),
      .o_wstrb(wstrb),
      .o_wlast(wlast),
      .i_bvalid(i_bvalid),
      .o_bready(bready),
      .i_bid(i_bid),
      .i_bresp(i_bresp),
      .o_fault_events(fault_events)
  );

  // sequencer model
  // run_r: started and not yet stopped
  // flight_r: words moved out by the sequencer and not yet absorbed, at most a
  // strobe and the launch shift right behind it
  logic [NUM_PARTITIONS-1:0] run_r;
  logic [NUM_PARTITIONS-1:0][1:0] age_r;
  logic [NUM_PARTITIONS-1:0][1:0] flight_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      run_r <= '0;
      age_r <= '0;
      flight_r <= '0;
    end else begin
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (i_start_valid[p]) begin
          run_r[p] <= 1'b1;
          age_r[p] <= '0;
          flight_r[p] <= '0;
        end else begin
          if (i_channel_stop[p]) begin
            run_r[p] <= 1'b0;
          end
          if (age_r[p] != 2'd3) begin
            age_r[p] <= age_r[p] + 1'b1;
          end
          flight_r[p] <= flight_r[p] + 2'(i_shift[p]) - 2'(i_raw_valid[p]);
        end
      end
    end
  end

  // channel records
  // Bursts are numbered in the order of their addresses, modulo 16, and the
  // length of each is kept from its address handshake.
  logic checking_r;
  logic reset_r;
  logic [BURST_W-1:0] aw_done_r;
  logic [BURST_W-1:0] w_done_r;
  logic [BURST_W-1:0] b_done_r;
  logic [7:0] beat_r;
  logic [LOG_DEPTH-1:0][7:0] length_r;
  logic aw_handshake;
  logic w_handshake;
  logic b_handshake;
  logic [BURST_W-1:0] w_gap;
  logic [BURST_W-1:0] aw_open;
  logic [BURST_W-1:0] w_open;
  logic [7:0] w_length;

  assign aw_handshake = awvalid && i_awready;
  assign w_handshake = wvalid && i_wready;
  assign b_handshake = i_bvalid && bready;
  assign w_gap = aw_done_r - w_done_r;
  assign aw_open = aw_done_r - b_done_r;
  assign w_open = w_done_r - b_done_r;
  assign w_length = (w_gap != '0) ? length_r[w_done_r[2:0]] : awlen;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      checking_r <= 1'b0;
      aw_done_r <= '0;
      w_done_r <= '0;
      b_done_r <= '0;
      beat_r <= '0;
    end else begin
      checking_r <= 1'b1;
      if (aw_handshake) begin
        aw_done_r <= aw_done_r + 1'b1;
      end
      if (w_handshake) begin
        beat_r <= wlast ? '0 : beat_r + 1'b1;
        if (wlast) begin
          w_done_r <= w_done_r + 1'b1;
        end
      end
      if (b_handshake) begin
        b_done_r <= b_done_r + 1'b1;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    reset_r <= !i_rst_n;
    if (aw_handshake) begin
      length_r[aw_done_r[2:0]] <= awlen;
    end
  end

  // bytes of a burst rounded up to a power of two
  function automatic logic [AXI_ADDR_W-1:0] burst_span(input logic [7:0] len);
    logic [AXI_ADDR_W-1:0] span;
    span = AXI_ADDR_W'(BEAT_BYTES);
    for (int step = 0; step < 8; step++) begin
      if (span < (AXI_ADDR_W'(len) + 1) * BEAT_BYTES) begin
        span = span << 1;
      end
    end
    return span;
  endfunction

  // FIFO reference
  logic [FIFO_COUNT_W-1:0] fifo_count_r;
  logic push;
  logic pop;
  logic flush;

  assign push  = u_dut.capture;
  assign pop   = u_dut.fifo_pop;
  assign flush = u_dut.take;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || flush) begin
      fifo_count_r <= '0;
    end else begin
      fifo_count_r <= fifo_count_r + FIFO_COUNT_W'(push) - FIFO_COUNT_W'(pop);
    end
  end

  // held cycles and the end wait
  // held_run_r and request_run_r count the consecutive cycles before the
  // present one, saturating.
  logic held;
  logic [AGE_W-1:0] held_run_r;
  logic [AGE_W-1:0] request_run_r;
  logic [NUM_PARTITIONS-1:0] dumping;

  assign held = (hold & i_held) != '0;
  assign dumping = (NUM_PARTITIONS'(1) << u_dut.part_r);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      held_run_r <= '0;
      request_run_r <= '0;
    end else begin
      if (!held) begin
        held_run_r <= '0;
      end else if (held_run_r != AGE_MAX) begin
        held_run_r <= held_run_r + 1'b1;
      end
      if (!i_end_request) begin
        request_run_r <= '0;
      end else if (request_run_r != AGE_MAX) begin
        request_run_r <= request_run_r + 1'b1;
      end
    end
  end

  dump_config_t config_r;

  always_ff @(posedge i_clk) begin
    config_r <= i_config;
  end

  // dump records
  // Every idle cycle takes the region start from DUMP_BASE and DUMP_PTR and
  // clears the counts, so while busy they belong to the dump that started
  // with the rise of busy. A burst at the region start is a header, and any
  // other burst is a data burst.
  localparam logic [7:0] HEADER_LEN = 8'(DUMP_HEADER_BEATS - 1);
  localparam logic [7:0] DATA_LEN = 8'(DUMP_BURST_BEATS - 1);
  localparam int WORD_W = 2 * AXI_DATA_W;
  localparam int WORD_BYTES = WORD_W / 8;
  localparam int WIDE_W = AXI_ADDR_W + 1;
  localparam logic [WIDE_W-1:0] SLOT = WIDE_W'(DUMP_SLOT_BYTES);

  logic busy_r;
  logic dump_start;
  logic [AXI_ADDR_W-1:0] region_r;
  logic [AXI_ADDR_W-1:0] region_ptr_r;
  logic [AXI_ADDR_W-1:0] ptr_before_r;
  logic reserved;
  logic [WIDE_W-1:0] region_end;
  logic [4:0] since_r;
  logic aw_shown_r;
  logic aw_new;
  logic header_new;
  logic data_new;
  logic [AXI_ADDR_W-1:0] aw_words;
  logic [AXI_ADDR_W-1:0] data_place;
  logic words_pending;
  logic open_sent_r;
  logic open_done_r;
  logic final_sent_r;
  logic short_sent_r;
  logic error_r;
  logic [AXI_ADDR_W-1:0] data_bursts_r;
  logic [AXI_ADDR_W-1:0] data_words_r;
  logic [AXI_ADDR_W-1:0] pushed_r;
  logic [AXI_ADDR_W-1:0] popped_r;
  logic picked_r;
  logic [AXI_ADDR_W-1:0] tracked_index_r;
  logic [WORD_W-1:0] tracked_word_r;
  logic [AXI_DATA_W-1:0] tracked_beat;
  logic [LOG_DEPTH-1:0][AXI_ADDR_W-1:0] address_r;
  logic [AXI_ADDR_W-1:0] w_burst_addr;
  logic [AXI_ADDR_W-1:0] w_offset;
  logic w_data;
  logic [AXI_ADDR_W-1:0] w_word;
  logic w_high;

  assign dump_start = busy && !busy_r;
  assign reserved = ptr != region_ptr_r;
  assign region_end = WIDE_W'(i_config.base) + WIDE_W'(ptr);
  assign aw_new = awvalid && !aw_shown_r;
  assign header_new = aw_new && (awaddr == region_r);
  assign data_new = aw_new && (awaddr != region_r);
  assign aw_words = AXI_ADDR_W'(awlen[7:1]) + 1'b1;
  assign data_place = region_r + AXI_ADDR_W'(DUMP_SLOT_BYTES) * (data_bursts_r + 1'b1);
  assign words_pending = !error_r && data_words_r != pushed_r;
  assign tracked_beat = w_high ? tracked_word_r[WORD_W-1:AXI_DATA_W] :
      tracked_word_r[AXI_DATA_W-1:0];

  // the burst of the beat on the data channel, and the word at its address
  assign w_burst_addr = (w_gap != '0) ? address_r[w_done_r[2:0]] : awaddr;
  assign w_data = w_burst_addr != region_r;
  assign w_offset = w_burst_addr + AXI_ADDR_W'(beat_r) * BEAT_BYTES - region_r -
      AXI_ADDR_W'(DUMP_SLOT_BYTES);
  assign w_word = w_offset >> $clog2(WORD_BYTES);
  assign w_high = w_offset[$clog2(BEAT_BYTES)];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      busy_r <= 1'b0;
      aw_shown_r <= 1'b0;
    end else begin
      busy_r <= busy;
      aw_shown_r <= awvalid && !i_awready;
    end
    ptr_before_r <= ptr;
    if (aw_handshake) begin
      address_r[aw_done_r[2:0]] <= awaddr;
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n || !busy) begin
      region_r <= i_config.base + (i_ptr_reset ? '0 : ptr);
      region_ptr_r <= i_ptr_reset ? '0 : ptr;
      since_r <= '0;
      open_sent_r <= 1'b0;
      open_done_r <= 1'b0;
      final_sent_r <= 1'b0;
      short_sent_r <= 1'b0;
      error_r <= 1'b0;
      data_bursts_r <= '0;
      data_words_r <= '0;
      pushed_r <= '0;
      popped_r <= '0;
      picked_r <= 1'b0;
    end else begin
      if (since_r != '1) begin
        since_r <= since_r + 1'b1;
      end

      // bursts and responses
      if (header_new) begin
        if (open_sent_r) begin
          final_sent_r <= 1'b1;
        end else begin
          open_sent_r <= 1'b1;
        end
      end
      if (data_new) begin
        data_bursts_r <= data_bursts_r + 1'b1;
        data_words_r  <= data_words_r + aw_words;
        if (awlen != DATA_LEN) begin
          short_sent_r <= 1'b1;
        end
      end
      if (b_handshake) begin
        open_done_r <= 1'b1;
        if (i_bresp != 2'b00) begin
          error_r <= 1'b1;
        end
      end

      // words, one of them tracked
      if (push) begin
        pushed_r <= pushed_r + 1'b1;
        if (i_pick && !picked_r) begin
          picked_r <= 1'b1;
          tracked_index_r <= pushed_r;
          tracked_word_r <= WORD_W'(i_raw_word);
        end
      end
      if (pop) begin
        popped_r <= popped_r + 1'b1;
      end
    end
  end

`ifdef FORMAL
  logic initial_r = 1'b1;

  // channel values of the cycle before
  logic aw_wait_r;
  logic [AXI_ADDR_W-1:0] awaddr_r;
  logic [7:0] awlen_r;
  logic [2:0] awsize_r;
  logic [1:0] awburst_r;
  logic w_wait_r;
  logic [AXI_DATA_W-1:0] wdata_r;
  logic [AXI_DATA_W/8-1:0] wstrb_r;
  logic wlast_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      aw_wait_r <= 1'b0;
      w_wait_r  <= 1'b0;
    end else begin
      aw_wait_r <= awvalid && !i_awready;
      w_wait_r  <= wvalid && !i_wready;
    end
    awaddr_r  <= awaddr;
    awlen_r   <= awlen;
    awsize_r  <= awsize;
    awburst_r <= awburst;
    wdata_r   <= wdata;
    wstrb_r   <= wstrb;
    wlast_r   <= wlast;
  end

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
  end

  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n && !reset_r);
    end
  end

  // environment
  always_comb begin
    // register rules: aligned buffer inside the address space, limit at most
    // 2^20, and no change while a dump runs or the session ends
    assume (i_config.base[6:0] == '0 && i_config.size[6:0] == '0);
    assume (33'(i_config.base) + 33'(i_config.size) <= 33'(1) << AXI_ADDR_W);
    assume (i_config.limit <= DUMP_LIMIT_W'(DUMP_LIMIT_MAX));
    if (checking_r && ((busy && !hung) || i_end_request)) begin
      assume (i_config == config_r);
    end
    assume (!(i_ptr_reset && busy));

    // scheduler: one start at a time, a legal LBIST descriptor, no start of a
    // partition that runs or whose dump is pending, and the session end only
    // once every dump has ended
    assume ((i_start_valid & (i_start_valid - 1'b1)) == '0);
    if (i_start_valid != '0) begin
      assume (i_start.desc.fields.lbist.chain_length != '0);
      assume (32'(i_start.desc.fields.lbist.interval_log) <= MAX_INTERVAL_LOG);
    end
    assume ((i_start_valid & (run_r | pending)) == '0);
    assume (!(i_end_request && (pending != '0 || i_start_valid != '0)));

    // sequencers: a word moves out only while not held, and is absorbed from
    // the third cycle after the start on
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      assume (!(i_channel_stop[p] && !run_r[p]));
      assume (!(i_shift[p] && (!run_r[p] || hold[p] || i_held[p] || flight_r[p] == 2'd2)));
      assume (!(i_held[p] && !(run_r[p] && hold[p])));
      assume (!(i_raw_valid[p] && (!run_r[p] || flight_r[p] == '0 || age_r[p] < 2'd2)));
    end

    // slave: a response only for a burst whose address and last beat are done
    assume (!(i_bvalid && (aw_open == '0 || w_open == '0)));
  end

  // immediate properties for the proof
  always_comb begin
    if (checking_r && i_rst_n) begin
      // address channel
      aw_held : assert (!(aw_wait_r && !awvalid));
      aw_payload_held :
      assert (!(aw_wait_r && (awaddr != awaddr_r || awlen != awlen_r || awsize != awsize_r ||
                              awburst != awburst_r)));
      aw_fields : assert (!(awvalid && (awlen > 8'd15 || awsize != 3'd3 || awburst != 2'b01)));
      aw_fixed : assert (awid == '0 && !awlock && awcache == '0 && awprot == '0);
      aw_aligned : assert (!(awvalid && (awaddr & (burst_span(awlen) - 1'b1)) != '0));
      aw_in_page :
      assert (!(awvalid && 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES > PAGE_BYTES));

      // data channel
      w_held : assert (!(w_wait_r && !wvalid));
      w_payload_held :
      assert (!(w_wait_r && (wdata != wdata_r || wstrb != wstrb_r || wlast != wlast_r)));
      w_strobes : assert (!(wvalid && wstrb != '1));
      w_addressed : assert (!(wvalid && (w_gap == '1 || (w_gap == '0 && !awvalid))));
      w_lead : assert (32'(w_gap) <= DUMP_MAX_OUTSTANDING || (w_gap == '1 && awvalid));
      w_beat_in_burst : assert (!(wvalid && beat_r > w_length));
      w_last_beat : assert (!(wvalid && wlast != (beat_r == w_length)));

      // bursts outstanding
      outstanding_max : assert (32'(aw_open) + 32'(awvalid) <= DUMP_MAX_OUTSTANDING);

      // FIFO
      fifo_count : assert (u_dut.fifo_count == fifo_count_r);
      fifo_no_overflow : assert (!(push && fifo_count_r >= FIFO_COUNT_W'(DUMP_FIFO_WORDS)));
      fifo_no_underflow : assert (!(pop && fifo_count_r == '0));
      fifo_level : assert (fifo_count_r <= FIFO_COUNT_W'(DUMP_FIFO_WORDS));

      // hold
      hold_dumping : assert (hold == '0 || (hold == dumping && u_dut.taking));
      hold_pending : assert ((hold & ~(pending & run_r)) == '0);
      held_bound : assert (!(held && held_run_r > AGE_W'(i_config.timeout)));

      // end of a session
      end_clear_bound :
      assert (!(i_end_request && request_run_r >= AGE_W'(i_config.timeout) && !end_clear));
    end
    if (reset_r) begin
      reset_quiet : assert (!awvalid && !wvalid);
    end
  end

  // induction helpers, the unit's registers against the channel records
  localparam logic [3:0] PHASE_SETUP = 4'd1;
  localparam logic [3:0] PHASE_DATA = 4'd6;
  localparam logic [3:0] PHASE_HUNG = 4'd8;

  localparam int FIFO_PTR_W = $clog2(DUMP_FIFO_WORDS);

  logic [1:0] dumping_flight;
  logic dumping_run;
  logic [BURST_W-1:0] issued;
  logic loaded_last;
  logic [BURST_W-1:0] head_burst;
  logic [1:0] head_slot;
  logic running;

  assign issued = aw_done_r + BURST_W'(awvalid);
  assign loaded_last = wvalid && wlast;
  assign head_burst = w_done_r + BURST_W'(loaded_last);
  assign head_slot = u_dut.u_axi.queue_read_r;
  assign running = u_dut.phase_r >= PHASE_SETUP && u_dut.phase_r <= PHASE_FINAL;

  always_comb begin
    dumping_flight = '0;
    dumping_run = 1'b0;
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      if (32'(u_dut.part_r) == p) begin
        dumping_flight = flight_r[p];
        dumping_run = run_r[p];
      end
    end
  end

  function automatic logic [7:0] length_of(input logic [BURST_W-1:0] burst);
    return (burst == aw_done_r) ? awlen : length_r[burst[2:0]];
  endfunction

  always_comb begin
    if (checking_r && i_rst_n) begin
      // addresses on 128-byte slots
      region_aligned : assert (u_dut.region_addr_r[6:0] == '0 && u_dut.data_addr_r[6:0] == '0);
      pointer_aligned : assert (u_dut.ptr_r[6:0] == '0 && u_dut.offset_r[6:0] == '0);
      length_aligned :
      assert (u_dut.avail_r[6:0] == '0 && u_dut.length_r[6:0] == '0 && u_dut.bytes_r[6:0] == '0);
      address_aligned : assert (u_dut.u_axi.awaddr_r[6:0] == '0);

      // burst queue and beats
      outstanding_count : assert (BURST_W'(u_dut.u_axi.outstanding_r) == issued - b_done_r);
      queue_count : assert (BURST_W'(u_dut.u_axi.queue_count_r) == issued - head_burst);
      queue_pointers :
      assert (u_dut.u_axi.queue_write_r ==
              u_dut.u_axi.queue_read_r + 2'(u_dut.u_axi.queue_count_r));
      for (int slot = 0; slot < DUMP_MAX_OUTSTANDING; slot++) begin
        if (32'(slot) < 32'(u_dut.u_axi.queue_count_r)) begin
          assert (8'(u_dut.u_axi.queue_r[2'(head_slot+2'(slot))].len) ==
                  length_of(head_burst + BURST_W'(slot)));
        end
      end
      w_open_max : assert (32'(w_open) <= 32'(aw_open) + 1);
      if (wvalid && !wlast) begin
        beat_loaded : assert (u_dut.u_axi.beat_r == 4'(beat_r + 1'b1) && head_burst == w_done_r);
      end else if (wvalid) begin
        last_loaded : assert (u_dut.u_axi.beat_r == '0);
      end else begin
        beat_waiting : assert (u_dut.u_axi.beat_r == 4'(beat_r));
      end
      beat_bound : assert (beat_r <= 8'd15 && (beat_r == '0 || w_gap != '1));
      beat_started :
      assert (!((beat_r != '0 && !wvalid) || (wvalid && !wlast)) ||
              u_dut.u_axi.queue_count_r != '0);
      beat_in_length : assert (beat_r == '0 || beat_r <= w_length);

      // FIFO state
      fifo_parts :
      assert (u_dut.u_fifo.count_r == u_dut.u_fifo.ram_count_r +
              FIFO_COUNT_W'(u_dut.u_fifo.head_valid_r) + FIFO_COUNT_W'(u_dut.u_fifo.pending_r) &&
              !(u_dut.u_fifo.head_valid_r && u_dut.u_fifo.pending_r));
      fifo_ram_count :
      assert (u_dut.u_fifo.ram_count_r <= FIFO_COUNT_W'(DUMP_FIFO_WORDS) &&
              u_dut.u_fifo.write_ptr_r - u_dut.u_fifo.read_ptr_r ==
              FIFO_PTR_W'(u_dut.u_fifo.ram_count_r));
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        assert (flight_r[p] != 2'd3);
      end
      fifo_room :
      assert (!u_dut.taking || 32'(fifo_count_r) + 32'(dumping_flight) <= DUMP_FIFO_WORDS);

      // dump control
      phase_legal : assert (u_dut.phase_r <= PHASE_HUNG);
      part_legal : assert (32'(u_dut.part_r) < NUM_PARTITIONS);
      pending_running : assert (pending == (running ? dumping : '0));
      taking_running :
      assert (!u_dut.taking_r || (u_dut.phase_r >= PHASE_SETUP && u_dut.phase_r <= PHASE_DATA));
      taking_run : assert (!u_dut.taking || dumping_run);
      held_count_matches :
      assert (!u_dut.taking_r || (held_run_r == AGE_W'(u_dut.held_count_r) &&
                                  u_dut.held_count_r <= i_config.timeout));
      end_count_matches :
      assert (!i_end_request || request_run_r == '0 || u_dut.outstanding == '0 ||
              (u_dut.end_count_r == ((request_run_r < AGE_W'(i_config.timeout)) ?
                                     DUMP_TIMEOUT_W'(request_run_r) : i_config.timeout)));
    end
  end

  // induction helpers, the unit's registers against the dump records
  localparam logic [3:0] PHASE_COUNT = 4'd2;
  localparam logic [3:0] PHASE_SIZE = 4'd3;
  localparam logic [3:0] PHASE_RESERVE = 4'd4;
  localparam logic [3:0] PHASE_OPEN = 4'd5;
  localparam int BURST_WORDS_FULL = DUMP_BURST_BEATS / 2;
  localparam logic [WIDE_W-1:0] SPACE = WIDE_W'(1) << AXI_ADDR_W;

  logic [3:0] phase;
  logic early;
  logic placed;
  logic [AXI_ADDR_W-1:0] addressed;
  logic header_period;
  logic [AXI_ADDR_W-1:0] queued_words;

  assign phase = u_dut.phase_r;
  assign early = phase >= PHASE_SETUP && phase <= PHASE_RESERVE;
  assign placed = phase >= PHASE_OPEN && phase <= PHASE_HUNG;
  assign addressed = data_words_r + (data_new ? aw_words : '0);
  assign header_period = !open_done_r || final_sent_r || phase == PHASE_FINAL;

  // words of the queued data bursts not yet loaded
  always_comb begin
    queued_words = '0;
    for (int slot = 0; slot < DUMP_MAX_OUTSTANDING; slot++) begin
      if (32'(slot) < 32'(u_dut.u_axi.queue_count_r) &&
          !u_dut.u_axi.queue_r[2'(head_slot+2'(slot))].header) begin
        queued_words += AXI_ADDR_W'(u_dut.u_axi.queue_r[2'(head_slot+2'(slot))].len[3:1]) + 1'b1;
      end
    end
    if (u_dut.u_axi.queue_count_r != '0 && !u_dut.u_axi.head.header) begin
      queued_words -= AXI_ADDR_W'(u_dut.u_axi.beat_r[3:1]);
    end
  end

  function automatic logic [AXI_ADDR_W-1:0] address_of(input logic [BURST_W-1:0] burst);
    return (burst == aw_done_r) ? awaddr : address_r[burst[2:0]];
  endfunction

  function automatic int bit_length(input logic [CHAIN_LEN_W-1:0] value);
    int length;
    length = 0;
    for (int position = 0; position < CHAIN_LEN_W; position++) begin
      if (value[position]) begin
        length = position + 1;
      end
    end
    return length;
  endfunction

  // order and region of a dump
  if (ORDER_CHECKS) begin : g_order
    always_comb begin
      if (checking_r && i_rst_n) begin
        // order of the bursts of a dump
        start_quiet : assert (!(dump_start && (aw_open != '0 || awvalid || wvalid)));
        burst_in_dump : assert (!(aw_new && (!busy || hung || dump_start || final_sent_r)));
        beat_in_dump : assert (!(wvalid && !busy));
        open_first : assert (!(aw_new && !open_sent_r && !(header_new && awlen == HEADER_LEN)));
        data_after_open : assert (!(data_new && (!open_done_r || error_r || short_sent_r)));
        final_after_data :
        assert (!(header_new && open_sent_r &&
                  (awlen != HEADER_LEN || aw_open != '0 || words_pending)));
        push_in_dump :
        assert (!(push && (!busy || hung || final_sent_r || (header_new && open_sent_r))));

        // region and data bursts
        region_reserved : assert (!(busy && since_r >= 5'd16 && !reserved));
        region_bounds :
        assert (!(busy && !hung && reserved && (WIDE_W'(ptr) < WIDE_W'(region_ptr_r) + SLOT ||
                                                ptr > i_config.size)));
        region_once :
        assert (!(busy && !dump_start && ptr_before_r != region_ptr_r && ptr != ptr_before_r));
        data_placed : assert (!(data_new && (awaddr != data_place || !awlen[0])));
        data_in_buffer :
        assert (!(data_new && (!reserved || WIDE_W'(awaddr) < WIDE_W'(region_r) + SLOT ||
                               WIDE_W'(awaddr) + (WIDE_W'(awlen) + 1) * BEAT_BYTES >
                               WIDE_W'(i_config.base) + WIDE_W'(i_config.size))));
        data_pushed : assert (!(data_new && data_words_r + aw_words > pushed_r));
      end
    end

    always_comb begin
      if (checking_r && i_rst_n) begin
        // idle and the steps before the open header
        if (!busy) begin
          idle_quiet :
          assert (aw_open == '0 && !awvalid && !wvalid && u_dut.u_axi.queue_count_r == '0);
        end
        if (early) begin
          early_quiet :
          assert (!open_sent_r && !open_done_r && !awvalid && !wvalid && aw_open == '0 &&
                  u_dut.u_axi.queue_count_r == '0 && !u_dut.header_sent_r &&
                  !u_dut.header_final_r && !u_dut.bus_error_r && !error_r &&
                  data_bursts_r == '0 && data_words_r == '0 && popped_r == '0 &&
                  ptr == u_dut.offset_r && (dump_start || ptr_before_r == ptr));
        end
        if (phase == PHASE_SETUP) begin
          setup_clear :
          assert (since_r == '0 && pushed_r == '0 && !u_dut.ready_r && u_dut.word_index_r == '0);
        end else if (phase == PHASE_COUNT) begin
          count_clear :
          assert (since_r == 5'd1 && pushed_r == '0 && !u_dut.ready_r && u_dut.word_index_r == '0);
        end else if (phase == PHASE_SIZE) begin
          size_time : assert (32'(since_r) + bit_length(u_dut.multiplier_r) <= 13);
        end else if (phase == PHASE_RESERVE) begin
          reserve_time : assert (since_r <= 5'd14);
        end

        // region
        if (busy) begin
          region_offset :
          assert (u_dut.offset_r == region_ptr_r && u_dut.chain_length_r != '0 &&
                  region_r[6:0] == '0);
        end
        if (busy && phase != PHASE_SETUP) begin
          region_start : assert (u_dut.region_addr_r == region_r);
          region_room :
          assert (u_dut.avail_r >= AXI_ADDR_W'(DUMP_SLOT_BYTES) &&
                  WIDE_W'(region_r) + WIDE_W'(u_dut.avail_r) <= SPACE);
          if (!hung) begin
            region_buffer :
            assert (WIDE_W'(u_dut.offset_r) + WIDE_W'(u_dut.avail_r) == WIDE_W'(i_config.size) &&
                    region_r == i_config.base + region_ptr_r);
          end
        end
        if (placed) begin
          region_length :
          assert (ptr == u_dut.offset_r + u_dut.length_r &&
                  u_dut.length_r >= AXI_ADDR_W'(DUMP_SLOT_BYTES) &&
                  u_dut.length_r <= u_dut.avail_r &&
                  (ptr_before_r == ptr || ptr_before_r == region_ptr_r));
        end

        // word counts
        if (busy && phase >= PHASE_SIZE) begin
          words_capacity :
          assert (pushed_r + AXI_ADDR_W'(u_dut.capacity_left_r) ==
                  (u_dut.avail_r - AXI_ADDR_W'(DUMP_SLOT_BYTES)) >> 4 &&
                  pushed_r <= (u_dut.avail_r - AXI_ADDR_W'(DUMP_SLOT_BYTES)) >> 4);
        end
        if (busy) begin
          words_fifo :
          assert (pushed_r - popped_r == AXI_ADDR_W'(fifo_count_r) &&
                  addressed - popped_r == queued_words && addressed <= pushed_r);
          words_unaddressed : assert (AXI_ADDR_W'(u_dut.unaddressed_r) == pushed_r - addressed);
          words_bursts :
          assert (data_words_r <= AXI_ADDR_W'(BURST_WORDS_FULL) * data_bursts_r &&
                  (short_sent_r || data_words_r == AXI_ADDR_W'(BURST_WORDS_FULL) * data_bursts_r));
          if (short_sent_r || (data_new && awlen != DATA_LEN)) begin
            words_short : assert (!u_dut.taking_r);
          end
          if (short_sent_r) begin
            words_short_all : assert (u_dut.unaddressed_r == '0);
          end
        end

        // phases against the bursts
        if (phase == PHASE_OPEN) begin
          open_phase :
          assert (u_dut.header_sent_r == (open_sent_r || awvalid) && (open_sent_r || !aw_shown_r) &&
                  (aw_open == '0 || open_sent_r) && !(aw_new && open_sent_r) && !open_done_r &&
                  !final_sent_r && data_bursts_r == '0 && data_words_r == '0 && popped_r == '0 &&
                  !u_dut.header_final_r && !u_dut.bus_error_r && !error_r &&
                  32'(aw_open) + 32'(awvalid) <= 1 &&
                  u_dut.data_addr_r == region_r + AXI_ADDR_W'(DUMP_SLOT_BYTES));
        end
        if (phase == PHASE_DATA) begin
          data_phase :
          assert (open_sent_r && open_done_r && !final_sent_r && u_dut.header_sent_r &&
                  !u_dut.header_final_r && u_dut.bus_error_r == error_r);
        end
        if (phase == PHASE_FINAL) begin
          final_phase :
          assert (open_sent_r && open_done_r && (final_sent_r || header_new) &&
                  u_dut.header_final_r && 32'(aw_open) + 32'(awvalid) <= 1);
        end
        if (busy && final_sent_r) begin
          final_end : assert (phase == PHASE_FINAL || phase == PHASE_HUNG);
        end
        if (phase >= PHASE_OPEN && phase <= PHASE_FINAL) begin
          data_next :
          assert (u_dut.data_addr_r == data_place + (data_new ? AXI_ADDR_W'(DUMP_SLOT_BYTES) : '0));
        end
        if (placed && phase != PHASE_OPEN) begin
          sent_open : assert (open_sent_r);
        end
        if (placed && !open_done_r) begin
          before_answer :
          assert (data_bursts_r == '0 && data_words_r == '0 && popped_r == '0 && !final_sent_r &&
                  !error_r && 32'(aw_open) + 32'(awvalid) <= 1);
        end
        if (busy && final_sent_r) begin
          after_final : assert (32'(aw_open) + 32'(awvalid) <= 1);
        end
        if (busy && (!open_done_r || final_sent_r || phase == PHASE_FINAL) && awvalid) begin
          header_waiting : assert (awaddr == region_r && awlen == HEADER_LEN);
        end else if (busy && awvalid) begin
          data_waiting : assert (awaddr != region_r);
        end
        if (hung && awvalid) begin
          hung_waiting : assert (aw_shown_r);
        end

        // bursts outstanding
        for (int slot = 0; slot < DUMP_MAX_OUTSTANDING; slot++) begin
          if (busy && 32'(slot) < 32'(u_dut.u_axi.queue_count_r)) begin
            assert (u_dut.u_axi.queue_r[2'(head_slot+2'(slot))].header ==
                    (address_of(head_burst + BURST_W'(slot)) == region_r) &&
                    u_dut.u_axi.queue_r[2'(head_slot+2'(slot))].header == header_period &&
                    (header_period ? length_of(head_burst + BURST_W'(slot)) == HEADER_LEN :
                     length_of(head_burst + BURST_W'(slot)) [0]));
          end
        end
        for (int slot = 0; slot < DUMP_MAX_OUTSTANDING; slot++) begin
          if (busy && 32'(slot) < 32'(aw_open) + 32'(awvalid)) begin
            assert ((address_of(b_done_r + BURST_W'(slot)) == region_r) == header_period &&
                    (!header_period || length_of(b_done_r + BURST_W'(slot)) == HEADER_LEN));
          end
        end
      end
    end
  end

  // narrowed environment of the cover tasks
  // Covers only show that the proof's environment reaches these states, so
  // they fix every input that the states do not need, which keeps the solver
  // fast enough for the 40 cycles that a hold takes.
  if (NARROW_ENV) begin : g_narrow
    always_comb begin
      assume (i_config.base == '0 && i_config.size == AXI_ADDR_W'(1 << 16));
      assume (i_config.limit == DUMP_LIMIT_W'(DUMP_LIMIT_MAX) && !i_ptr_reset);
      assume (i_start.entry == '0 && i_start.run && i_start.desc.common.dump);
      assume (i_start.desc.common.seed_count == '0);
      assume (i_start.desc.fields.lbist.interval_log <= INTERVAL_LOG_W'(4));
      assume (i_start.desc.fields.lbist.chain_length <= CHAIN_LEN_W'(4));
      assume (i_arm_interval == '0 && i_raw_word == '0 && i_bid == '0);
    end
  end

  // reachability
  always_comb begin
    if (checking_r && i_rst_n) begin
      cover (u_dut.phase_r == PHASE_FINAL && b_handshake &&
             u_dut.final_status_r == DUMP_COMPLETE && u_dut.words_written_r > 32'd1);
      cover (held);
      cover (u_dut.hold_expiry);
      cover (hung);
      cover (hung && aw_open != '0 && wvalid);
      cover (32'(aw_open) + 32'(awvalid) == DUMP_MAX_OUTSTANDING);
      cover (wvalid && w_gap == '0 && awvalid);
      cover (i_end_request && end_clear && u_dut.outstanding != '0);
      cover (u_dut.phase_r == PHASE_FINAL && u_dut.final_status_r == DUMP_BUS_ERROR);
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking_r);

  // the environment rules, checked on the testbench
  env_config_a :
  assert property (i_config.base[6:0] == '0 && i_config.size[6:0] == '0 &&
                   33'(i_config.base) + 33'(i_config.size) <= 33'(1) << AXI_ADDR_W &&
                   i_config.limit <= DUMP_LIMIT_W'(DUMP_LIMIT_MAX));
  env_config_stable_a :
  assert property ((busy && !hung) || i_end_request |-> i_config == config_r);
  env_ptr_reset_a :
  assert property (i_ptr_reset |-> !busy);
  env_one_start_a :
  assert property ($onehot0(i_start_valid));
  env_start_a :
  assert property (i_start_valid != '0 |-> i_start.desc.fields.lbist.chain_length != '0 &&
                   32'(i_start.desc.fields.lbist.interval_log) <= MAX_INTERVAL_LOG);
  env_start_idle_a :
  assert property ((i_start_valid & (run_r | pending)) == '0);
  env_end_request_a :
  assert property (i_end_request |-> pending == '0 && i_start_valid == '0);
  env_stop_a :
  assert property ((i_channel_stop & ~run_r) == '0);
  env_shift_a :
  assert property ((i_shift & ~run_r) == '0 && (i_shift & (hold | i_held)) == '0);
  env_held_a :
  assert property ((i_held & ~(run_r & hold)) == '0);
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_env
    env_flight_a :
    assert property (i_shift[p] |-> flight_r[p] != 2'd2);
    env_raw_a :
    assert property (i_raw_valid[p] |-> run_r[p] && flight_r[p] != '0 && age_r[p] >= 2'd2);
  end
  env_response_a :
  assert property (i_bvalid |-> aw_open != '0 && w_open != '0);

  // properties
  aw_held_a :
  assert property (awvalid && !i_awready |=> awvalid && $stable(
      awaddr
  ) && $stable(
      awlen
  ) && $stable(
      awsize
  ) && $stable(
      awburst
  ));
  aw_fields_a :
  assert property (awvalid |-> awlen <= 8'd15 && awsize == 3'd3 && awburst == 2'b01);
  aw_fixed_a :
  assert property (awid == '0 && !awlock && awcache == '0 && awprot == '0);
  aw_aligned_a :
  assert property (awvalid |-> (awaddr & (burst_span(awlen) - 1'b1)) == '0);
  aw_in_page_a :
  assert property (awvalid |-> 32'(awaddr[11:0]) + (32'(awlen) + 1) * BEAT_BYTES <= PAGE_BYTES);
  w_held_a :
  assert property (wvalid && !i_wready |=> wvalid && $stable(
      wdata
  ) && $stable(
      wstrb
  ) && $stable(
      wlast
  ));
  w_strobes_a :
  assert property (wvalid |-> wstrb == '1);
  w_addressed_a :
  assert property (wvalid |-> w_gap != '1 && (w_gap != '0 || awvalid));
  w_lead_a :
  assert property (32'(w_gap) <= DUMP_MAX_OUTSTANDING || (w_gap == '1 && awvalid));
  w_last_beat_a :
  assert property (wvalid |-> beat_r <= w_length && wlast == (beat_r == w_length));
  outstanding_max_a :
  assert property (32'(aw_open) + 32'(awvalid) <= DUMP_MAX_OUTSTANDING);
  fifo_count_a :
  assert property (u_dut.fifo_count == fifo_count_r);
  fifo_no_overflow_a :
  assert property (push |-> fifo_count_r < FIFO_COUNT_W'(DUMP_FIFO_WORDS));
  fifo_no_underflow_a :
  assert property (pop |-> fifo_count_r != '0);
  hold_dumping_a :
  assert property (hold != '0 |-> hold == dumping && u_dut.taking);
  hold_pending_a :
  assert property ((hold & ~(pending & run_r)) == '0);
  held_bound_a :
  assert property (held |-> held_run_r <= AGE_W'(i_config.timeout));
  end_clear_bound_a :
  assert property (i_end_request && request_run_r >= AGE_W'(i_config.timeout) |-> end_clear);
  fifo_level_a :
  assert property (fifo_count_r <= FIFO_COUNT_W'(DUMP_FIFO_WORDS));
  reset_quiet_a :
  assert property (@(posedge i_clk) disable iff (1'b0) reset_r |-> !awvalid && !wvalid);

  // order, region and words of a dump
  start_quiet_a :
  assert property (dump_start |-> aw_open == '0 && !awvalid && !wvalid);
  burst_in_dump_a :
  assert property (aw_new |-> busy && !hung && !dump_start && !final_sent_r);
  beat_in_dump_a :
  assert property (wvalid |-> busy);
  open_first_a :
  assert property (aw_new && !open_sent_r |-> header_new && awlen == HEADER_LEN);
  data_after_open_a :
  assert property (data_new |-> open_done_r && !error_r && !short_sent_r);
  final_after_data_a :
  assert property (header_new && open_sent_r |-> awlen == HEADER_LEN && aw_open == '0 &&
                   !words_pending);
  push_in_dump_a :
  assert property (push |-> busy && !hung && !final_sent_r && !(header_new && open_sent_r));
  region_reserved_a :
  assert property (busy && since_r >= 5'd16 |-> reserved);
  region_bounds_a :
  assert property (busy && !hung && reserved |->
                   WIDE_W'(ptr) >= WIDE_W'(region_ptr_r) + SLOT && ptr <= i_config.size);
  region_once_a :
  assert property (busy && !dump_start && ptr_before_r != region_ptr_r |-> ptr == ptr_before_r);
  data_placed_a :
  assert property (data_new |-> awaddr == data_place && awlen[0]);
  data_in_region_a :
  assert property (data_new |-> reserved && WIDE_W'(awaddr) >= WIDE_W'(region_r) + SLOT &&
                   WIDE_W'(awaddr) + (WIDE_W'(awlen) + 1) * BEAT_BYTES <= region_end);
  data_pushed_a :
  assert property (data_new |-> data_words_r + aw_words <= pushed_r);
  beat_pushed_a :
  assert property (busy && wvalid && w_data |-> w_word < pushed_r);
  beat_value_a :
  assert property (busy && wvalid && w_data && picked_r && w_word == tracked_index_r |->
                   wdata == tracked_beat);
`endif

endmodule
