module mbst_formal_regs
  import mbst_pkg::*;
(
    input logic                                 i_clk,
    input logic                                 i_rst_n,
    input logic                                 i_psel,
    input logic                                 i_penable,
    input logic                                 i_pwrite,
    input logic           [     APB_ADDR_W-1:0] i_paddr,
    input logic           [     APB_DATA_W-1:0] i_pwdata,
    input logic           [   APB_DATA_W/8-1:0] i_pstrb,
    input logic           [                2:0] i_pprot,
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
    input result_record_t                       i_token,
    input logic                                 i_token_pick
);

  localparam int PTR_W = $clog2(RQ_DEPTH);
  localparam int WORDS = $bits(result_record_t) / APB_DATA_W;
  localparam logic [RQ_LEVEL_W-1:0] DEPTH = RQ_LEVEL_W'(RQ_DEPTH);

  logic        [APB_DATA_W-1:0] prdata;
  logic                         pready;
  logic                         pslverr;
  config_t                      register_config;
  online_cmd_t                  online_cmd;
  fault_vec_t                   fault_clear;
  logic        [           1:0] inject_set;
  logic        [           1:0] inject_clear;
  logic                         event_clear;
  logic                         queue_alert;
  logic        [RQ_LEVEL_W-1:0] rq_level;
  fault_vec_t                   fault_events;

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
    fault_events
  };

  // completed accesses
  // The requester holds the address and direction until o_pready, so they
  // name the access that completes in the o_pready cycle.
  logic             data_read;
  logic [WORDS-1:0] data_word;
  logic             pop_write;
  logic             pop_done;

  always_comb begin
    for (int word = 0; word < WORDS; word++) begin
      data_word[word] = i_paddr == REG_RQ_DATA0 + APB_ADDR_W'(4 * word);
    end
  end

  assign data_read = pready && !i_pwrite && |data_word;
  assign pop_write = pready && i_pwrite && i_paddr == REG_RQ_POP;
  assign pop_done  = pop_write && !pslverr;

  // reference queue and tracked token
  // A record is pushed by the scheduler port and leaves with a pop write
  // that completes without an error. The read data of an access is taken in
  // the cycle before o_pready, so the head state of that cycle is kept.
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

  logic unused_token;

  assign unused_token = ^{token_in, ahead};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      token_head_r <= 1'b0;
      empty_r      <= 1'b1;
    end else begin
      token_head_r <= token_head;
      empty_r      <= model_level == '0;
    end
  end

  // the token word a data read should return
  logic [APB_DATA_W-1:0] token_word;

  always_comb begin
    token_word = '0;
    for (int word = 0; word < WORDS; word++) begin
      if (data_word[word]) begin
        token_word = i_token[APB_DATA_W*word+:APB_DATA_W];
      end
    end
  end

  // immediate properties for the proof
  always_comb begin
    if (checking && i_rst_n) begin
      // a read of the head returns the token's words while it is the head
      token_read_at_head : assert (!(data_read && token_head_r && prdata != token_word));

      // an empty queue reads as zero and refuses a pop
      empty_reads_zero : assert (!(data_read && empty_r && prdata != '0));
      empty_pop_refused : assert (!(pop_write && empty_r && !pslverr));
    end
  end

`ifdef FORMAL
  logic                    initial_r = 1'b1;
  logic                    access_r;
  logic [  APB_ADDR_W-1:0] paddr_r;
  logic                    pwrite_r;
  logic [  APB_DATA_W-1:0] pwdata_r;
  logic [APB_DATA_W/8-1:0] pstrb_r;

  always_ff @(posedge i_clk) begin
    initial_r <= 1'b0;
    access_r  <= i_rst_n && i_psel && i_penable && !pready;
    paddr_r   <= i_paddr;
    pwrite_r  <= i_pwrite;
    pwdata_r  <= i_pwdata;
    pstrb_r   <= i_pstrb;
  end

  // environment
  // Reset comes first. The requester holds an access until o_pready, and the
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
  end

  // induction helpers, the register state against the reference
  always_comb begin
    if (checking && i_rst_n) begin
      ready_after_access : assert (u_dut.pready_r == access_r);
      pop_strobe :
      assert (u_dut.pop_r == (access_r && pwrite_r && paddr_r == REG_RQ_POP && !pslverr));
      if (!access_r) begin
        idle_read_data : assert (prdata == '0);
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
  empty_reads_zero_a :
  assert property (data_read && empty_r |-> prdata == '0);
  empty_pop_refused_a :
  assert property (pop_write && empty_r |-> pslverr);
`endif

endmodule
