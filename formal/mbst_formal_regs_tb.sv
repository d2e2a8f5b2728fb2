module mbst_formal_regs_tb
  import mbst_pkg::*;
#(
    parameter bit DEBUG_PORT = 1'b0,
    parameter int CYCLES = 400000
);

  logic                              clk;
  logic                              rst_n;
  logic                              psel;
  logic                              penable;
  logic                              pwrite;
  logic           [  APB_ADDR_W-1:0] paddr;
  logic           [  APB_DATA_W-1:0] pwdata;
  logic           [APB_DATA_W/8-1:0] pstrb;
  logic                              push_want;
  logic                              push_valid;
  result_record_t                    push_record;
  result_record_t                    token;
  logic                              pick_want;
  logic                              token_pick;
  logic                              dbg_valid;
  dbg_request_t                      dbg_request;

  mbst_formal_regs #(
      .DEBUG_PORT(DEBUG_PORT)
  ) u_harness (
      .i_clk              (clk),
      .i_rst_n            (rst_n),
      .i_psel             (psel),
      .i_penable          (penable),
      .i_pwrite           (pwrite),
      .i_paddr            (paddr),
      .i_pwdata           (pwdata),
      .i_pstrb            (pstrb),
      .i_pprot            (3'd0),
      .i_dbg_valid        (dbg_valid),
      .i_dbg_request      (dbg_request),
      .i_fault_status     ('0),
      .i_inject_status    (2'd0),
      .i_session_event    (1'b0),
      .i_boot_status      ('0),
      .i_boot_config_valid(1'b0),
      .i_boot_config      ('0),
      .i_session_state    (SESSION_IDLE),
      .i_session_target   ('0),
      .i_push_valid       (push_valid),
      .i_push_record      (push_record),
      .i_fuse_load_done   (1'b0),
      .i_fuse_bad_count   (8'd0),
      .i_trim_codes       ('0),
      .i_capture_table    (CAPTURE_TABLE_RESET),
      .i_dump_ptr         ('0),
      .i_dump_busy        (1'b0),
      .i_dump_hung        (1'b0),
      .i_dump_next_seq    ('0),
      .i_token            (token),
      .i_token_pick       (token_pick)
  );

  initial begin
    clk = 1'b0;
    forever #1 clk = ~clk;
  end

  function automatic result_record_t random_record();
    return result_record_t'({$urandom(), $urandom(), $urandom(), $urandom()});
  endfunction

  // one APB transfer, setup phase, access phase until o_pready, one idle cycle
  task automatic transfer(input logic write, input logic [APB_ADDR_W-1:0] address,
                          input logic [APB_DATA_W-1:0] data, output logic [APB_DATA_W-1:0] rdata,
                          output logic error);
    psel    <= 1'b1;
    penable <= 1'b0;
    pwrite  <= write;
    paddr   <= address;
    pwdata  <= data;
    pstrb   <= '1;
    @(posedge clk);
    penable <= 1'b1;
    do begin
      @(posedge clk);
    end while (!u_harness.pready);
    rdata = u_harness.prdata;
    error = u_harness.pslverr;
    psel    <= 1'b0;
    penable <= 1'b0;
    @(posedge clk);
  endtask

  // stimulus
  // After each reset the firmware unlocks the block and drains the queue as
  // the interface specifies: the status, the four record words, then the
  // pop with the head sequence number from the status. It sometimes pops
  // without looking, reads out of turn or locks the block again, so pops of an
  // empty queue and refused pops occur too. The push rate changes every few
  // thousand cycles, so the queue swings between empty and full.
  logic                  counting;
  int                    push_rate;
  int                    tokens;
  int                    head_reads;
  int                    empty_pops;
  int                    full_cycles;
  int                    refused_pops;
  logic [APB_DATA_W-1:0] rdata;
  logic                  error;
  logic [  RQ_SEQ_W-1:0] head_seq;
  logic                  unused_rdata;

  assign unused_rdata = ^rdata;

  initial begin
    counting = 1'b0;
    refused_pops = 0;
    rst_n = 1'b0;
    psel = 1'b0;
    penable = 1'b0;
    pwrite = 1'b0;
    paddr = '0;
    pwdata = '0;
    pstrb = '0;
    token = random_record();
    repeat (4) @(posedge clk);
    rst_n    <= 1'b1;
    counting <= 1'b1;
    forever begin
      // reset and unlock
      if ($urandom_range(299) == 0) begin
        rst_n <= 1'b0;
        token <= random_record();
        @(posedge clk);
        rst_n <= 1'b1;
        @(posedge clk);
      end
      if ($urandom_range(99) == 0) begin
        transfer(1'b1, REG_LOCK, 32'd1, rdata, error);
      end
      if (u_harness.u_dut.locked_r) begin
        transfer(1'b1, REG_KEY, KEY_FIRST, rdata, error);
        transfer(1'b1, REG_KEY, KEY_SECOND, rdata, error);
      end

      // drain one record
      case ($urandom_range(
          9
      ))
        0: begin
          transfer(1'b1, REG_RQ_POP, $urandom(), rdata, error);
          refused_pops += int'(error);
        end
        1: transfer(1'b0, REG_RQ_DATA0 + APB_ADDR_W'(4 * $urandom_range(3)), '0, rdata, error);
        default: begin
          transfer(1'b0, REG_RQ_STATUS, '0, rdata, error);
          if (!rdata[8] || $urandom_range(9) == 0) begin
            head_seq = rdata[RQ_SEQ_LSB+:RQ_SEQ_W];
            for (int word = 0; word < 4; word++) begin
              transfer(1'b0, REG_RQ_DATA0 + APB_ADDR_W'(4 * word), '0, rdata, error);
            end
            transfer(1'b1, REG_RQ_POP, APB_DATA_W'(head_seq), rdata, error);
            refused_pops += int'(error);
          end
        end
      endcase
      repeat ($urandom_range(3)) @(posedge clk);
    end
  end

  // debug port
  // With DEBUG_PORT set, a debugger reads the queue registers and pops the
  // head, mostly with the right sequence number, holding each request until
  // the ready and leaving at least the next cycle idle.
  logic debug_answered;

  always_ff @(posedge clk) begin
    if (!rst_n) begin
      dbg_valid      <= 1'b0;
      dbg_request    <= '0;
      debug_answered <= 1'b0;
    end else if (dbg_valid) begin
      dbg_valid      <= !u_harness.dbg_ready;
      debug_answered <= u_harness.dbg_ready;
    end else if (DEBUG_PORT && !debug_answered && $urandom_range(7) == 0) begin
      dbg_valid <= 1'b1;
      case ($urandom_range(
          3
      ))
        0: dbg_request <= '{write: 1'b0, address: REG_RQ_STATUS, data: '0};
        1:
        dbg_request <= '{
            write: 1'b0,
            address: REG_RQ_DATA0 + APB_ADDR_W'(4 * $urandom_range(3)),
            data: '0
        };
        default: begin
          dbg_request <= '{
              write: 1'b1,
              address: REG_RQ_POP,
              data: $urandom_range(3) == 0 ? $urandom() : APB_DATA_W'(u_harness.u_dut.rq_head_seq)
          };
        end
      endcase
    end else begin
      debug_answered <= 1'b0;
    end
  end

  // scheduler side
  always_ff @(posedge clk) begin
    if (!counting) begin
      push_rate <= 30;
    end else if ($urandom_range(2999) == 0) begin
      push_rate <= $urandom_range(100);
    end
    push_want   <= $urandom_range(99) < push_rate;
    pick_want   <= $urandom_range(19) == 0;
    push_record <= $urandom_range(19) == 0 ? token : random_record();
  end

  // The scheduler never pushes into a full queue. The token is only picked
  // on a push that carries it.
  assign push_valid = push_want && u_harness.rq_level != RQ_LEVEL_W'(RQ_DEPTH);
  assign token_pick = pick_want && push_record == token;

  // case counts and the end of the run
  int cycle;
  int debug_pops;
  int meetings;

  always_ff @(posedge clk) begin
    if (!counting) begin
      cycle       <= 0;
      tokens      <= 0;
      head_reads  <= 0;
      empty_pops  <= 0;
      full_cycles <= 0;
      debug_pops  <= 0;
      meetings    <= 0;
    end else begin
      cycle <= cycle + 1;
      if (rst_n) begin
        tokens      <= tokens + int'(u_harness.token_pop);
        head_reads  <= head_reads + int'(u_harness.data_read && u_harness.token_head_r);
        empty_pops  <= empty_pops + int'(u_harness.pop_write && u_harness.empty_r);
        full_cycles <= full_cycles + int'(u_harness.rq_level == RQ_LEVEL_W'(RQ_DEPTH));
        debug_pops  <= debug_pops + int'(u_harness.debug_pop_done);
        meetings    <= meetings + int'(u_harness.u_dut.apb_wait && u_harness.u_dut.debug_wait);
      end
      if (cycle == CYCLES) begin
        $display("registers: %0d tokens, %0d head reads, %0d empty pops, %0d refused, %0d full",
                 tokens, head_reads, empty_pops, refused_pops, full_cycles);
        $display("registers: %0d debug pops, %0d cycles with both requesters waiting", debug_pops,
                 meetings);
        if (tokens == 0 || head_reads == 0 || empty_pops == 0 || refused_pops == 0 ||
            full_cycles == 0 || (DEBUG_PORT && (debug_pops == 0 || meetings == 0))) begin
          $fatal(1, "registers: stimulus missed a case");
        end
        $finish;
      end
    end
  end

endmodule
