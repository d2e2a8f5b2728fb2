module mbst_formal_regs
  import mbst_pkg::*;
#(
    parameter bit DEBUG_PORT = 1'b0
) (
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_psel,
    input logic                                 i_penable,
    input logic                                 i_pwrite,
    input logic           [     APB_ADDR_W-1:0] i_paddr,
    input logic           [     APB_DATA_W-1:0] i_pwdata,
    input logic           [   APB_DATA_W/8-1:0] i_pstrb,
    input logic           [                2:0] i_pprot,
    input logic                                 i_dbg_valid,
    input dbg_request_t                         i_dbg_request,
    input fault_vec_t                           i_fault_status,
    input logic           [                1:0] i_inject_status,
    input logic                                 i_session_event,
    input boot_status_t                         i_boot_status,
    input logic                                 i_boot_config_valid,
    input boot_config_t                         i_boot_config,
    input session_state_e                       i_session_state,
    input logic           [ONLINE_TARGET_W-1:0] i_session_target,
    input logic                                 i_push_valid,
    input result_record_t                       i_push_record,
    input logic                                 i_fuse_load_done,
    input logic           [                7:0] i_fuse_bad_count,
    input trim_codes_t                          i_trim_codes,
    input capture_table_t                       i_capture_table,
    input logic           [     AXI_ADDR_W-1:0] i_dump_ptr,
    input logic                                 i_dump_busy,
    input logic                                 i_dump_hung,
    input logic           [     DUMP_SEQ_W-1:0] i_dump_next_seq,
    input result_record_t                       i_token,
    input logic                                 i_token_pick
);

  localparam int PTR_W = $clog2(RQ_DEPTH);
  localparam int WORDS = $bits(result_record_t) / APB_DATA_W;
  localparam logic [RQ_LEVEL_W-1:0] DEPTH = RQ_LEVEL_W'(RQ_DEPTH);

  logic          [APB_DATA_W-1:0] prdata;
  logic                           pready;
  logic                           pslverr;
  config_t                        register_config;
  online_cmd_t                    online_cmd;
  fault_vec_t                     fault_clear;
  logic          [           1:0] inject_set;
  logic          [           1:0] inject_clear;
  logic                           event_clear;
  logic                           queue_alert;
  logic          [RQ_LEVEL_W-1:0] rq_level;
  fault_vec_t                     fault_events;
  dump_config_t                   dump_config;
  logic                           dump_ptr_reset;
  logic                           dbg_valid;
  dbg_request_t                   dbg_request;
  logic                           dbg_ready;
  dbg_response_t                  dbg_response;

  // The debug port is tied off unless DEBUG_PORT is set.
  assign dbg_valid   = DEBUG_PORT && i_dbg_valid;
  assign dbg_request = DEBUG_PORT ? i_dbg_request : '0;

  mbst_regs u_dut (
      .i_clk              (i_clk),
      .i_rst_n            (i_rst_n),
      .i_psel             (i_psel),
      .i_penable          (i_penable),
      .i_pwrite           (i_pwrite),
      .i_paddr            (i_paddr),
      .i_pwdata           (i_pwdata),
      .i_pstrb            (i_pstrb),
      .i_pprot            (i_pprot),
      .o_prdata           (prdata),
      .o_pready           (pready),
      .o_pslverr          (pslverr),
      .i_dbg_valid        (dbg_valid),
      .i_dbg_request      (dbg_request),
      .o_dbg_ready        (dbg_ready),
      .o_dbg_response     (dbg_response),
      .o_config           (register_config),
      .o_online_cmd       (online_cmd),
      .o_fault_clear      (fault_clear),
      .o_inject_set       (inject_set),
      .o_inject_clear     (inject_clear),
      .o_event_clear      (event_clear),
      .o_queue_alert      (queue_alert),
      .i_fault_status     (i_fault_status),
      .i_inject_status    (i_inject_status),
      .i_session_event    (i_session_event),
      .i_boot_status      (i_boot_status),
      .i_boot_config_valid(i_boot_config_valid),
      .i_boot_config      (i_boot_config),
      .i_session_state    (i_session_state),
      .i_session_target   (i_session_target),
      .i_push_valid       (i_push_valid),
      .i_push_record      (i_push_record),
      .o_rq_level         (rq_level),
      .i_fuse_load_done   (i_fuse_load_done),
      .i_fuse_bad_count   (i_fuse_bad_count),
      .i_trim_codes       (i_trim_codes),
      .i_capture_table    (i_capture_table),
      .o_dump_config      (dump_config),
      .o_dump_ptr_reset   (dump_ptr_reset),
      .i_dump_ptr         (i_dump_ptr),
      .i_dump_busy        (i_dump_busy),
      .i_dump_hung        (i_dump_hung),
      .i_dump_next_seq    (i_dump_next_seq),
      .o_fault_events     (fault_events)
  );

  // outputs the properties do not use
  logic unused_outputs;

  assign unused_outputs = ^{
    register_config,
    online_cmd,
    fault_clear,
    inject_set,
    inject_clear,
    event_clear,
    queue_alert,
    fault_events,
    dump_config,
    dump_ptr_reset
  };

  // completed accesses
  // Both requesters hold the address and direction until their ready, so
  // they name the access that completes in the ready cycle.
  logic             data_read;
  logic [WORDS-1:0] data_word;
  logic             debug_read;
  logic [WORDS-1:0] debug_word;
  logic             pop_write;
  logic             debug_pop_done;
  logic             pop_done;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      data_word[word]  = i_paddr == REG_RQ_DATA0 + APB_ADDR_W'(4 * word);
      debug_word[word] = dbg_request.address == REG_RQ_DATA0 + APB_ADDR_W'(4 * word);
    end
  end

  assign debug_read = dbg_ready && !dbg_request.write && |debug_word;

  assign data_read = pready && !i_pwrite && |data_word;
  assign pop_write = pready && i_pwrite && i_paddr == REG_RQ_POP;
  assign debug_pop_done = dbg_ready && dbg_request.write && dbg_request.address == REG_RQ_POP &&
      !dbg_response.error;
  assign pop_done = (pop_write && !pslverr) || debug_pop_done;

  // reference queue and tracked token
  // A record is pushed by the scheduler port and leaves with a pop write
  // that completes without an error. The read data of an access is taken in
  // the cycle before o_pready, so the head state of that cycle is kept, after
  // a pop answered in that cycle, which the access already sees.
  logic                  checking;
  logic [RQ_LEVEL_W-1:0] model_level;
  logic                  token_in;
  logic [RQ_LEVEL_W-1:0] ahead;
  logic                  token_head;
  logic                  token_pop;
  logic [     PTR_W-1:0] token_address;
  logic                  token_head_r;
  logic                  empty_r;

  mbst_formal_queue_token u_token (
      .i_clk           (i_clk),
      .i_rst_n         (i_rst_n),
      .i_push          (i_push_valid),
      .i_pop           (pop_done),
      .i_push_record   (i_push_record),
      .i_token         (i_token),
      .i_token_pick    (i_token_pick),
      .i_head          (u_dut.rq_head),
      .i_level         (rq_level),
      .i_level_register(u_dut.u_queue.level_r),
      .i_stored        (u_dut.u_queue.stored_r),
      .i_read_ptr      (u_dut.u_queue.read_ptr_r),
      .i_write_ptr     (u_dut.u_queue.write_ptr_r),
      .i_next_record   (u_dut.u_queue.next_record),
      .i_ram_head      (u_dut.u_queue.u_ram.g_array.mem_r[u_dut.u_queue.read_ptr_r]),
      .i_ram_token     (u_dut.u_queue.u_ram.g_array.mem_r[token_address]),
      .o_checking      (checking),
      .o_model_level   (model_level),
      .o_token_in      (token_in),
      .o_ahead         (ahead),
      .o_token_head    (token_head),
      .o_token_pop     (token_pop),
      .o_token_address (token_address)
  );


  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_head_r <= 1'b0;
      empty_r      <= 1'b1;
    end else begin
      token_head_r <= pop_done ? token_in && ahead == RQ_LEVEL_W'(1) : token_head;
      empty_r      <= model_level - RQ_LEVEL_W'(pop_done) == '0;
    end
  end

  // the token word a data read should return
  logic [APB_DATA_W-1:0] token_word;
  logic [APB_DATA_W-1:0] debug_token_word;

  always_comb begin
    token_word = '0;
    debug_token_word = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (data_word[word]) begin
        token_word = i_token[APB_DATA_W*word+:APB_DATA_W];
      end
      if (debug_word[word]) begin
        debug_token_word = i_token[APB_DATA_W*word+:APB_DATA_W];
      end
    end
  end

  // waits of the two requesters, in cycles since the access was presented
  logic [1:0] apb_wait_r;
  logic [1:0] debug_wait_r;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_wait_r   <= '0;
      debug_wait_r <= '0;
    end else begin
      apb_wait_r   <= i_psel && i_penable && !pready && apb_wait_r != 2'd3 ? apb_wait_r + 1'b1 : '0;
      debug_wait_r <= dbg_valid && !dbg_ready && debug_wait_r != 2'd3 ? debug_wait_r + 1'b1 : '0;
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking && i_rst_n) begin
      // one access a cycle, answered within two cycles
      one_access_a_cycle : assert (!(pready && dbg_ready));
      apb_two_waits : assert (!(apb_wait_r == 2'd2 && !pready));
      debug_two_waits : assert (!(debug_wait_r == 2'd2 && !dbg_ready));

      // a read of the head returns the token's words while it is the head
      token_read_at_head : assert (!(data_read && token_head_r && prdata != token_word));
      debug_read_at_head :
      assert (!(debug_read && token_head_r && dbg_response.data != debug_token_word));

      // an empty queue reads as zero and refuses a pop
      empty_reads_zero : assert (!(data_read && empty_r && prdata != '0));
      empty_pop_refused : assert (!(pop_write && empty_r && !pslverr));
    end
  end

`ifdef FORMAL
  logic                            initial_r = 1'b1;
  logic                            access_r;
  logic                            apb_taken_r;
  logic         [  APB_ADDR_W-1:0] paddr_r;
  logic                            pwrite_r;
  logic         [  APB_DATA_W-1:0] pwdata_r;
  logic         [APB_DATA_W/8-1:0] pstrb_r;
  logic                            debug_waiting_r;
  logic                            debug_answered_r;
  dbg_request_t                    debug_request_r;

  always_ff @(posedge i_clk) begin
    initial_r        <= 1'b0;
    access_r         <= i_rst_n && i_psel && i_penable && !pready;
    apb_taken_r      <= i_rst_n && u_dut.take_apb;
    paddr_r          <= i_paddr;
    pwrite_r         <= i_pwrite;
    pwdata_r         <= i_pwdata;
    pstrb_r          <= i_pstrb;
    debug_waiting_r  <= i_rst_n && dbg_valid && !dbg_ready;
    debug_answered_r <= i_rst_n && dbg_valid && dbg_ready;
    debug_request_r  <= dbg_request;
  end

  // environment
  // Reset comes first. Each requester holds an access until its ready, the
  // debug port drops its request in the cycle after the ready, and the
  // scheduler never pushes into a full queue.
  always_comb begin
    if (initial_r) begin
      assume (!i_rst_n);
    end
    if (i_rst_n) begin
      assume (!(i_push_valid && rq_level == DEPTH));
    end
    if (!initial_r && access_r && i_rst_n) begin
      assume (i_psel && i_penable && i_paddr == paddr_r && i_pwrite == pwrite_r &&
              i_pwdata == pwdata_r && i_pstrb == pstrb_r);
    end
    if (!initial_r && debug_waiting_r && i_rst_n) begin
      assume (i_dbg_valid && i_dbg_request == debug_request_r);
    end
    if (!initial_r && debug_answered_r && i_rst_n) begin
      assume (!i_dbg_valid);
    end
  end

  // induction helpers, the register state against the reference
  always_comb begin
    if (checking && i_rst_n) begin
      ready_after_access : assert (u_dut.pready_r == apb_taken_r);
      pop_strobe : assert (u_dut.pop_r == pop_done);
      if (!apb_taken_r) begin
        idle_read_data : assert (prdata == '0);
      end
      if (!DEBUG_PORT) begin
        debug_idle : assert (!dbg_ready);
      end
    end
  end

  // reachability
  always_comb begin
    if (checking && i_rst_n) begin
      cover (data_read && token_head_r && data_word[WORDS-1]);
      cover (token_pop && model_level == RQ_LEVEL_W'(2));
      cover (pop_done && i_push_valid);
      cover (pop_write && empty_r);
      if (DEBUG_PORT) begin
        cover (apb_wait_r == 2'd2 && pready);
        cover (debug_wait_r == 2'd2 && dbg_ready);
        cover (debug_pop_done && token_pop);
        cover (debug_read && token_head_r && debug_word[WORDS-1]);
      end
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  default clocking sample_clock @(posedge i_clk);
  endclocking
  default disable iff (!i_rst_n || !checking);

  // head and empty queue
  token_read_at_head_a :
  assert property (data_read && token_head_r |-> prdata == token_word);
  debug_read_at_head_a :
  assert property (debug_read && token_head_r |-> dbg_response.data == debug_token_word);
  empty_reads_zero_a :
  assert property (data_read && empty_r |-> prdata == '0);
  empty_pop_refused_a :
  assert property (pop_write && empty_r |-> pslverr);

  // one access a cycle
  one_access_a_cycle_a :
  assert property (!(pready && dbg_ready));
  apb_two_waits_a :
  assert property (apb_wait_r == 2'd2 |-> pready);
  debug_two_waits_a :
  assert property (debug_wait_r == 2'd2 |-> dbg_ready);
`endif

endmodule
