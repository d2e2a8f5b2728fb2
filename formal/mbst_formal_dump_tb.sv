module mbst_formal_dump_tb #(
    parameter int NUM_PARTITIONS = 2,
    parameter int NUM_CHAINS = 8,
    parameter int CYCLES = 1000000
);

  import mbst_pkg::*;

  logic clk;
  logic rst_n;
  dump_config_t dump_config;
  logic ptr_reset;
  logic arm_valid;
  logic [PART_W-1:0] arm_partition;
  logic [PATTERN_W-1:0] arm_interval;
  logic [NUM_PARTITIONS-1:0] start_valid;
  slot_start_t start;
  logic end_request;
  logic [NUM_PARTITIONS-1:0] shift;
  logic [NUM_PARTITIONS-1:0] held;
  logic [NUM_PARTITIONS-1:0] channel_stop;
  logic [NUM_PARTITIONS-1:0] raw_valid;
  logic [NUM_CHAINS-1:0] raw_word;
  logic awready;
  logic wready;
  logic bvalid;
  logic [AXI_ID_W-1:0] bid;
  logic [1:0] bresp;
  logic pick;

  mbst_formal_dump #(
      .NUM_PARTITIONS(NUM_PARTITIONS),
      .NUM_CHAINS(NUM_CHAINS)
  ) u_harness (
      .i_clk(clk),
      .i_rst_n(rst_n),
      .i_config(dump_config),
      .i_ptr_reset(ptr_reset),
      .i_arm_valid(arm_valid),
      .i_arm_partition(arm_partition),
      .i_arm_interval(arm_interval),
      .i_start_valid(start_valid),
      .i_start(start),
      .i_end_request(end_request),
      .i_shift(shift),
      .i_held(held),
      .i_channel_stop(channel_stop),
      .i_raw_valid(raw_valid),
      .i_raw_word(raw_word),
      .i_awready(awready),
      .i_wready(wready),
      .i_bvalid(bvalid),
      .i_bid(bid),
      .i_bresp(bresp),
      .i_pick(pick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  // sequencer state, one per partition
  // A run gives patterns of chain_length strobes, one every four cycles, each
  // word absorbed two cycles after its strobe. A launch-on-shift pattern adds
  // a launch shift after its last strobe, absorbed one to three cycles later.
  typedef struct {
    bit running;
    int patterns_left;
    int strobes_left;
    int chain_length;
    bit los;
    bit launch_due;
    int wait_cycles;
    int abort_at;
    int due[2];
    int in_flight;
  } sequencer_t;

  sequencer_t sequencer[NUM_PARTITIONS];
  int cycle;
  logic counting;
  int quiet_until;
  int slave_mode;
  int mode_left;
  int answer_at[$];
  int addressed;
  int completed;
  int scheduled;
  int request_left;

  // case counts
  int complete_dumps;
  int held_cycles;
  int hold_expiries;
  int hung_entries;
  int bus_errors;
  int end_timeouts;
  int full_outstanding;
  int data_ahead;
  int raw_words;
  int tracked_beats;

  task automatic new_config();
    logic [AXI_ADDR_W-1:0] size;
    size = AXI_ADDR_W'($urandom_range(4) == 0 ? $urandom_range(6) : $urandom_range(512, 8)) << 7;
    dump_config.size = size;
    dump_config.base = AXI_ADDR_W'($urandom_range(1 << 20)) << 7;
    if (33'(dump_config.base) + 33'(size) > (33'(1) << AXI_ADDR_W)) begin
      dump_config.base = '0;
    end
    dump_config.limit = $urandom_range(3) == 0 ? DUMP_LIMIT_W'($urandom_range(4)) :
        DUMP_LIMIT_W'(DUMP_LIMIT_MAX);
    case ($urandom_range(
        5
    ))
      0: dump_config.timeout = '0;
      1: dump_config.timeout = DUMP_TIMEOUT_W'($urandom_range(3, 1));
      2: dump_config.timeout = DUMP_TIMEOUT_W'($urandom_range(20, 4));
      default: dump_config.timeout = DUMP_TIMEOUT_W'($urandom_range(300, 21));
    endcase
  endtask

  task automatic clear_models();
    for (int p = 0; p < NUM_PARTITIONS; p++) begin
      sequencer[p].running = 1'b0;
      sequencer[p].in_flight = 0;
      sequencer[p].launch_due = 1'b0;
    end
    answer_at.delete();
    scheduled = 0;
    request_left = 0;
  endtask

  // stimulus
  // Inputs change at the falling edge from the state after the rising edge,
  // so the models see the cycle's own register outputs.
  initial begin
    logic starting;
    logic [$clog2(NUM_PARTITIONS)-1:0] part;

    counting = 1'b0;
    rst_n = 1'b0;
    ptr_reset = 1'b0;
    arm_valid = 1'b0;
    arm_partition = '0;
    arm_interval = '0;
    start_valid = '0;
    start = '0;
    end_request = 1'b0;
    shift = '0;
    held = '0;
    channel_stop = '0;
    raw_valid = '0;
    raw_word = '0;
    awready = 1'b0;
    wready = 1'b0;
    bvalid = 1'b0;
    bid = '0;
    bresp = '0;
    pick = 1'b0;
    slave_mode = 0;
    mode_left = 0;
    quiet_until = 0;
    new_config();
    clear_models();
    repeat (4) @(negedge clk);
    rst_n = 1'b1;
    counting = 1'b1;

    for (cycle = 0; cycle < CYCLES; cycle++) begin
      @(negedge clk);
      ptr_reset = 1'b0;
      arm_valid = 1'b0;
      start_valid = '0;
      channel_stop = '0;
      shift = '0;
      held = '0;
      raw_valid = '0;
      bvalid = 1'b0;
      raw_word = NUM_CHAINS'($urandom);
      pick = $urandom_range(15) == 0;

      // rare core reset
      if (!rst_n) begin
        rst_n = 1'b1;
        continue;
      end
      if ($urandom_range(99999) == 0) begin
        rst_n = 1'b0;
        clear_models();
        continue;
      end

      // slave: fast, slow, steady at a beat every fourth cycle, or stalled
      if (mode_left == 0) begin
        slave_mode = $urandom_range(7);
        slave_mode = slave_mode < 3 ? 0 : slave_mode < 5 ? 1 : slave_mode < 7 ? 2 : 3;
        mode_left  = slave_mode == 3 ? $urandom_range(400, 20) : $urandom_range(3000, 200);
      end
      mode_left--;
      while (scheduled < addressed && scheduled < completed) begin
        answer_at.push_back(cycle + $urandom_range(12));
        scheduled++;
      end
      case (slave_mode)
        0: begin
          awready = $urandom_range(3) != 0;
          wready  = $urandom_range(7) != 0;
        end
        1: begin
          awready = $urandom_range(7) == 0;
          wready  = $urandom_range(5) == 0;
        end
        2: begin
          awready = 1'b1;
          wready  = cycle % 4 == 0;
        end
        default: begin
          awready = 1'b0;
          wready  = 1'b0;
        end
      endcase
      if (answer_at.size() != 0 && answer_at[0] <= cycle && slave_mode != 3) begin
        void'(answer_at.pop_front());
        bvalid = 1'b1;
        bid = AXI_ID_W'($urandom);
        bresp = $urandom_range(59) == 0 ? 2'b10 : 2'b00;
      end

      // session end
      if (request_left > 0) begin
        request_left--;
        end_request = request_left != 0;
      end else if (u_harness.pending == '0 && $urandom_range(u_harness.hung ? 9 : 1999) == 0) begin
        request_left = $urandom_range(32'(dump_config.timeout) + 8, 1);
        end_request  = 1'b1;
      end else begin
        end_request = 1'b0;
      end

      // registers, changed only while no dump runs and no start is near
      if (!end_request && cycle >= quiet_until && (!u_harness.busy || u_harness.hung)) begin
        if ($urandom_range(499) == 0) begin
          new_config();
          quiet_until = cycle + 2;
        end else if (!u_harness.busy && $urandom_range(199) == 0) begin
          ptr_reset   = 1'b1;
          quiet_until = cycle + 2;
        end
      end

      // scheduler: arm, then start the second run, or start a run with no dump
      starting = 1'b0;
      part = $bits(part)'($urandom_range(NUM_PARTITIONS - 1));
      if (!end_request && cycle >= quiet_until && !ptr_reset && !sequencer[part].running &&
          !u_harness.run_r[part] && !u_harness.pending[part] && $urandom_range(
              39
          ) == 0) begin
        starting = 1'b1;
      end
      if ($urandom_range(29) == 0) begin
        arm_valid = 1'b1;
        arm_partition = PART_W'($urandom_range(NUM_PARTITIONS));
        arm_interval = PATTERN_W'($urandom_range(2));
      end
      if (starting) begin
        start_valid[part] = 1'b1;
        start = '0;
        start.entry = ENTRY_W'($urandom);
        start.run = $urandom_range(7) != 0;
        start.desc.common.dump = $urandom_range(7) != 0;
        start.desc.common.retry = 1'b1;
        start.desc.fields.lbist.chain_length = CHAIN_LEN_W'($urandom_range(16, 1));
        start.desc.fields.lbist.interval_log = INTERVAL_LOG_W'($urandom_range(5));
        start.desc.fields.lbist.patterns = PATTERN_W'($urandom_range(64, 1));
        sequencer[part].running = 1'b1;
        sequencer[part].patterns_left = 32'(start.desc.fields.lbist.patterns);
        sequencer[part].chain_length = 32'(start.desc.fields.lbist.chain_length);
        sequencer[part].strobes_left = sequencer[part].chain_length;
        sequencer[part].los = $urandom_range(1) != 0;
        sequencer[part].launch_due = 1'b0;
        sequencer[part].wait_cycles = 1;
        sequencer[part].abort_at = $urandom_range(2) == 0 ? cycle + $urandom_range(600, 4) : -1;
        sequencer[part].in_flight = 0;
      end

      // sequencers and response channels
      for (int p = 0; p < NUM_PARTITIONS; p++) begin
        if (!sequencer[p].running || start_valid[p]) begin
          continue;
        end

        // words absorbed
        if (sequencer[p].in_flight != 0 && sequencer[p].due[0] <= cycle &&
            u_harness.age_r[p] >= 2'd2) begin
          raw_valid[p] = 1'b1;
          sequencer[p].due[0] = sequencer[p].due[1];
          sequencer[p].in_flight--;
        end

        // end of the run, after its last word or at an abort
        if (cycle == sequencer[p].abort_at ||
            (sequencer[p].patterns_left == 0 && sequencer[p].in_flight == 0)) begin
          channel_stop[p] = 1'b1;
          sequencer[p].running = 1'b0;
          sequencer[p].in_flight = 0;
          continue;
        end
        if (sequencer[p].patterns_left == 0) begin
          continue;
        end

        // strobes and launch shifts
        if (sequencer[p].wait_cycles > 0) begin
          sequencer[p].wait_cycles--;
        end else if (u_harness.hold[p]) begin
          held[p] = 1'b1;
        end else if (u_harness.flight_r[p] != 2'd2) begin
          shift[p] = 1'b1;
          sequencer[p].due[sequencer[p].in_flight] =
              cycle + (sequencer[p].launch_due ? $urandom_range(3, 1) : 2);
          if (sequencer[p].in_flight == 1 && sequencer[p].due[1] < sequencer[p].due[0]) begin
            sequencer[p].due[1] = sequencer[p].due[0];
          end
          sequencer[p].in_flight++;
          if (sequencer[p].launch_due) begin
            sequencer[p].launch_due = 1'b0;
            sequencer[p].patterns_left--;
            sequencer[p].strobes_left = sequencer[p].chain_length;
            sequencer[p].wait_cycles  = $urandom_range(6, 2);
          end else begin
            sequencer[p].strobes_left--;
            sequencer[p].wait_cycles = 3;
            if (sequencer[p].strobes_left == 0) begin
              if (sequencer[p].los) begin
                sequencer[p].launch_due  = 1'b1;
                sequencer[p].wait_cycles = 0;
              end else begin
                sequencer[p].patterns_left--;
                sequencer[p].strobes_left = sequencer[p].chain_length;
                sequencer[p].wait_cycles  = $urandom_range(6, 3);
              end
            end
          end
        end
      end
    end

    $display("dump: %0d complete dumps, %0d held cycles, %0d hold expiries, %0d hung",
             complete_dumps, held_cycles, hold_expiries, hung_entries);
    $display("dump: %0d bus errors, %0d end waits cut, %0d cycles with 4 bursts, %0d beats ahead",
             bus_errors, end_timeouts, full_outstanding, data_ahead);
    $display("dump: %0d raw words, %0d tracked beats", raw_words, tracked_beats);
    if (complete_dumps == 0 || held_cycles == 0 || hold_expiries == 0 || hung_entries == 0 ||
        bus_errors == 0 || end_timeouts == 0 || full_outstanding == 0 || data_ahead == 0 ||
        tracked_beats == 0) begin
      $fatal(1, "dump: stimulus missed a case");
    end
    $finish;
  end

  // slave bookkeeping: a response is due up to 12 cycles after a burst has
  // both its address and its last beat
  always_ff @(posedge clk) begin
    if (!rst_n) begin
      addressed <= 0;
      completed <= 0;
    end else begin
      addressed <= addressed + int'(u_harness.aw_handshake);
      completed <= completed + int'(u_harness.w_handshake && u_harness.wlast);
    end
  end

  // case counts
  always_ff @(posedge clk) begin
    if (!counting) begin
      complete_dumps <= 0;
      held_cycles <= 0;
      hold_expiries <= 0;
      hung_entries <= 0;
      bus_errors <= 0;
      end_timeouts <= 0;
      full_outstanding <= 0;
      data_ahead <= 0;
      raw_words <= 0;
      tracked_beats <= 0;
    end else if (rst_n) begin
      complete_dumps <= complete_dumps + int'(u_harness.u_dut.phase_r == 4'd7 &&
                                              u_harness.b_handshake &&
                                              u_harness.u_dut.final_status_r == DUMP_COMPLETE &&
                                              u_harness.u_dut.words_written_r != '0);
      held_cycles <= held_cycles + int'(u_harness.held);
      hold_expiries <= hold_expiries + int'(u_harness.u_dut.hold_expiry);
      hung_entries <= hung_entries + int'(u_harness.u_dut.wait_expiry);
      bus_errors <= bus_errors + int'(u_harness.u_dut.response_error);
      end_timeouts <= end_timeouts + int'(end_request && u_harness.end_clear &&
                                          u_harness.u_dut.outstanding != '0);
      full_outstanding <= full_outstanding + int'(32'(u_harness.u_dut.outstanding) ==
                                                  DUMP_MAX_OUTSTANDING);
      data_ahead <= data_ahead + int'(u_harness.w_handshake && u_harness.w_gap == '0);
      raw_words <= raw_words + int'(u_harness.push);
      tracked_beats <= tracked_beats + int'(u_harness.w_handshake && u_harness.w_data &&
                                            u_harness.picked_r &&
                                            u_harness.w_word == u_harness.tracked_index_r);
    end
  end

endmodule
