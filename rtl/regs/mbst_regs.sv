module mbst_regs
  import mbst_pkg::*;
#(
    parameter bit ONLINE_EN = 1'b1,
    parameter bit REPAIR_EN = 1'b1,
    parameter bit OSC_EN = 1'b1
) (
    input  logic                                 i_clk,
    input  logic                                 i_rst_n,
    input  logic                                 i_psel,
    input  logic                                 i_penable,
    input  logic                                 i_pwrite,
    input  logic           [     APB_ADDR_W-1:0] i_paddr,
    input  logic           [     APB_DATA_W-1:0] i_pwdata,
    input  logic           [   APB_DATA_W/8-1:0] i_pstrb,
    input  logic           [                2:0] i_pprot,
    output logic           [     APB_DATA_W-1:0] o_prdata,
    output logic                                 o_pready,
    output logic                                 o_pslverr,
    input  logic                                 i_dbg_valid,
    input  dbg_request_t                         i_dbg_request,
    output logic                                 o_dbg_ready,
    output dbg_response_t                        o_dbg_response,
    output config_t                              o_config,
    output online_cmd_t                          o_online_cmd,
    output fault_vec_t                           o_fault_clear,
    output logic           [                1:0] o_inject_set,
    output logic           [                1:0] o_inject_clear,
    output logic                                 o_event_clear,
    output logic                                 o_queue_alert,
    input  fault_vec_t                           i_fault_status,
    input  logic           [                1:0] i_inject_status,
    input  logic                                 i_session_event,
    input  boot_status_t                         i_boot_status,
    input  logic                                 i_boot_config_valid,
    input  boot_config_t                         i_boot_config,
    input  session_state_e                       i_session_state,
    input  logic           [ONLINE_TARGET_W-1:0] i_session_target,
    input  logic                                 i_push_valid,
    input  result_record_t                       i_push_record,
    output logic           [     RQ_LEVEL_W-1:0] o_rq_level,
    input  logic                                 i_fuse_load_done,
    input  logic           [                7:0] i_fuse_bad_count,
    input  trim_codes_t                          i_trim_codes,
    input  capture_table_t                       i_capture_table,
    output dump_config_t                         o_dump_config,
    output logic                                 o_dump_ptr_reset,
    input  logic           [     AXI_ADDR_W-1:0] i_dump_ptr,
    input  logic                                 i_dump_busy,
    input  logic                                 i_dump_hung,
    input  logic           [     DUMP_SEQ_W-1:0] i_dump_next_seq,
    output fault_vec_t                           o_fault_events
);

  localparam int DATA_W = APB_DATA_W;
  localparam logic [APB_DATA_W/8-1:0] FULL_STROBE = '1;

  // field positions
  localparam int IRQ_SESSION_BIT = 29;
  localparam int IRQ_QUEUE_BIT = 30;
  localparam int INJECT_STATUS_LSB = 30;
  localparam int SESSION_START_BIT = 8;
  localparam int CAPTURE_PER_WORD = DATA_W / 8;
  localparam int DUMP_ALIGN_W = $clog2(DUMP_SLOT_BYTES);
  localparam int DUMP_BLOCK_W = AXI_ADDR_W - DUMP_ALIGN_W;
  localparam int DUMP_SEQ_LSB = 8;

  function automatic logic [2*NUM_FAULT_SRC-1:0] class_reset();
    logic [2*NUM_FAULT_SRC-1:0] classes;
    for (int source = 0; source < NUM_FAULT_SRC; source++) begin
      classes[2*source+:2] = source == FAULT_PARITY ? CLASS_UNRECOVERABLE : CLASS_RECOVERABLE;
    end
    return classes;
  endfunction

  localparam config_t CONFIG_RESET = '{
      budget: '1,
      quiesce_debounce: 16'h0010,
      quiesce_timeout: 16'h0010,
      lock_timeout: 16'h0010,
      clksel_timeout: 16'h0100,
      reset_policy: '0,
      fault_class: class_reset(),
      fault_irq_enable: '0,
      session_irq_enable: 1'b0,
      queue_irq_enable: 1'b0,
      queue_threshold: '0,
      fuse_program_enable: 1'b0
  };

  // access selection
  logic                                        apb_wait;
  logic                                        debug_wait;
  logic                                        take_apb;
  logic                                        take_debug;
  logic                                        apb_turn_r;
  logic                                        access;
  logic                                        access_write;
  logic           [            APB_ADDR_W-1:0] access_address;
  logic           [                DATA_W-1:0] access_data;
  logic           [          APB_DATA_W/8-1:0] access_strobe;
  logic                                        write_access;
  logic                                        read_access;

  // responses
  logic           [                DATA_W-1:0] read_data;
  logic                                        mapped;
  logic                                        write_error;
  logic                                        access_error;
  logic                                        pready_r;
  logic                                        pslverr_r;
  logic           [                DATA_W-1:0] prdata_r;
  logic                                        dbg_ready_r;
  logic                                        dbg_error_r;
  logic           [                DATA_W-1:0] dbg_data_r;

  // address decode
  logic                                        hit_id;
  logic                                        hit_key;
  logic                                        hit_lock;
  logic                                        hit_boot_status;
  logic                                        hit_session_status;
  logic                                        hit_session_ctrl;
  logic                                        hit_budget;
  logic                                        hit_reset_policy;
  logic                                        hit_fault_status;
  logic                                        hit_fault_class0;
  logic                                        hit_fault_class1;
  logic                                        hit_fault_irq_en;
  logic                                        hit_fault_inject;
  logic                                        hit_event_status;
  logic                                        hit_rq_status;
  logic                                        hit_rq_threshold;
  logic           [                       3:0] hit_rq_data;
  logic                                        hit_rq_pop;
  logic                                        hit_parity_inject;
  logic                                        hit_quiesce_cfg;
  logic                                        hit_clock_cfg;
  logic                                        hit_fuse_ctrl;
  logic                                        hit_fuse_status;
  logic                                        hit_trim_status;
  logic                                        hit_build;
  logic           [                       1:0] hit_capture_table;
  logic                                        hit_dump_base;
  logic                                        hit_dump_size;
  logic                                        hit_dump_limit;
  logic                                        hit_dump_timeout;
  logic                                        hit_dump_ptr;
  logic                                        hit_dump_status;
  logic                                        dump_refused;
  logic           [            DUMP_BLOCK_W:0] dump_room_base;
  logic           [            DUMP_BLOCK_W:0] dump_room_size;
  logic                                        apb_past_base;
  logic                                        apb_past_size;
  logic                                        debug_past_base;
  logic                                        debug_past_size;
  logic                                        dump_past_end;
  logic                                        hit_read_only;
  logic                                        hit_absent;
  logic                                        hit_protected;
  logic                                        hit_idle_only;
  logic                                        session_idle;
  logic                                        start_refused;
  logic                                        pop_refused;

  // key sequence
  logic                                        key_match_first;
  logic                                        key_match_second;
  logic                                        locked_r;
  logic                                        key_armed_r;
  logic                                        key_update_r;
  logic                                        key_arm_r;
  logic                                        key_unlock_r;
  logic                                        key_fault_r;
  logic                                        lock_set_r;
  logic                                        locked_view;
  logic                                        key_armed_view;

  // write strobes, high in the cycle with o_pready
  logic                                        write_accept;
  logic           [                DATA_W-1:0] write_data_r;
  logic                                        write_budget_r;
  logic                                        write_fault_class0_r;
  logic                                        write_fault_class1_r;
  logic                                        write_fault_irq_en_r;
  logic                                        write_rq_threshold_r;
  logic                                        write_quiesce_cfg_r;
  logic                                        write_clock_cfg_r;
  logic                                        write_fuse_ctrl_r;
  logic                                        write_dump_base_r;
  logic                                        write_dump_size_r;
  logic                                        write_dump_limit_r;
  logic                                        write_dump_timeout_r;
  logic                                        write_dump_ptr_r;
  logic                                        pop_r;
  logic                                        parity_flip_r;
  fault_vec_t                                  fault_clear_r;
  logic           [                       1:0] inject_set_r;
  logic           [                       1:0] inject_clear_r;
  logic                                        event_clear_r;
  online_cmd_t                                 online_cmd_r;

  // configuration and parity
  config_t                                     config_r;
  config_t                                     config_view;
  config_t                                     config_nxt;
  logic                                        config_update;
  logic                                        parity_r;
  logic                                        parity_nxt;
  logic                                        mismatch_r;
  logic                                        mismatch;
  logic                                        parity_event_r;
  dump_config_t                                dump_r;
  dump_config_t                                dump_view;
  dump_config_t                                dump_nxt;

  // result queue
  result_record_t                              rq_head;
  result_record_t                              rq_next_record;
  logic           [              RQ_SEQ_W-1:0] rq_head_seq;
  logic           [            RQ_LEVEL_W-1:0] rq_level;
  logic                                        rq_empty;
  logic                                        rq_full;
  logic                                        queue_alert_r;
  logic           [$bits(result_record_t)-1:0] head_view;
  logic           [              RQ_SEQ_W-1:0] head_seq_view;
  logic           [            RQ_LEVEL_W-1:0] level_view;
  logic                                        empty_view;
  logic                                        full_view;

  // status of the neighbouring units
  session_state_e                              session_state_view;
  logic           [       ONLINE_TARGET_W-1:0] session_target_view;
  fault_vec_t                                  fault_status_view;
  logic           [                       1:0] inject_status_view;
  logic                                        session_event_view;

  logic                                        unused_pprot;

  assign unused_pprot = ^i_pprot;

  // access selection
  // One access is taken a cycle, from APB or the debug port, and answered in
  // the next. When both wait, the requester not served last goes first. The
  // decision and the read data are registered in the cycle the access is
  // taken, and the write strobes act at the end of the answer cycle.
  assign apb_wait = i_psel && i_penable && !pready_r;
  assign debug_wait = i_dbg_valid && !dbg_ready_r;
  assign take_apb = apb_wait && (apb_turn_r || !debug_wait);
  assign take_debug = debug_wait && !take_apb;
  assign access = take_apb || take_debug;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      apb_turn_r <= 1'b1;
    end else if (access) begin
      apb_turn_r <= take_debug;
    end
  end

  assign access_write = take_debug ? i_dbg_request.write : i_pwrite;
  assign access_address = take_debug ? i_dbg_request.address : i_paddr;
  assign access_data = take_debug ? i_dbg_request.data : i_pwdata;
  assign access_strobe = take_debug ? FULL_STROBE : i_pstrb;
  assign write_access = access && access_write;
  assign read_access = access && !access_write;

  // state after the access answered in this cycle
  // An access taken right after one from the other requester is decided while
  // the strobes of the first are still in flight. Its checks and read data
  // take the first one's effects from these views, which equal the registered
  // state whenever no access is being answered.
  assign locked_view = lock_set_r || (locked_r && !key_unlock_r);
  assign key_armed_view = key_update_r ? key_arm_r : key_armed_r;
  assign head_seq_view = rq_head_seq + RQ_SEQ_W'(pop_r);
  assign level_view = rq_level - RQ_LEVEL_W'(pop_r);
  assign empty_view = rq_empty || (pop_r && rq_level == RQ_LEVEL_W'(1));
  assign full_view = rq_full && !pop_r;
  assign head_view = pop_r ? rq_next_record : rq_head;
  assign session_state_view = online_cmd_r.valid ? SESSION_ONLINE : i_session_state;
  assign session_target_view = online_cmd_r.valid ? online_cmd_r.target : i_session_target;
  assign session_idle = session_state_view == SESSION_IDLE;

  always_comb begin
    fault_status_view = i_fault_status & ~fault_clear_r;
    fault_status_view[FAULT_KEY_SEQUENCE] = fault_status_view[FAULT_KEY_SEQUENCE] || key_fault_r;
  end

  assign inject_status_view = (i_inject_status & ~inject_clear_r) | inject_set_r;
  assign session_event_view = i_session_event && !event_clear_r;

  assign hit_id = access_address == REG_ID;
  assign hit_key = access_address == REG_KEY;
  assign hit_lock = access_address == REG_LOCK;
  assign hit_boot_status = access_address == REG_BOOT_STATUS;
  assign hit_session_status = access_address == REG_SESSION_STATUS;
  assign hit_session_ctrl = access_address == REG_SESSION_CTRL;
  assign hit_budget = access_address == REG_BUDGET;
  assign hit_reset_policy = access_address == REG_RESET_POLICY;
  assign hit_fault_status = access_address == REG_FAULT_STATUS;
  assign hit_fault_class0 = access_address == REG_FAULT_CLASS0;
  assign hit_fault_class1 = access_address == REG_FAULT_CLASS1;
  assign hit_fault_irq_en = access_address == REG_FAULT_IRQ_EN;
  assign hit_fault_inject = access_address == REG_FAULT_INJECT;
  assign hit_event_status = access_address == REG_EVENT_STATUS;
  assign hit_rq_status = access_address == REG_RQ_STATUS;
  assign hit_rq_threshold = access_address == REG_RQ_THRESHOLD;
  assign hit_rq_data[0] = access_address == REG_RQ_DATA0;
  assign hit_rq_data[1] = access_address == REG_RQ_DATA1;
  assign hit_rq_data[2] = access_address == REG_RQ_DATA2;
  assign hit_rq_data[3] = access_address == REG_RQ_DATA3;
  assign hit_rq_pop = access_address == REG_RQ_POP;
  assign hit_parity_inject = access_address == REG_PARITY_INJECT;
  assign hit_quiesce_cfg = access_address == REG_QUIESCE_CFG;
  assign hit_clock_cfg = access_address == REG_CLOCK_CFG;
  assign hit_fuse_ctrl = access_address == REG_FUSE_CTRL;
  assign hit_fuse_status = access_address == REG_FUSE_STATUS;
  assign hit_trim_status = access_address == REG_TRIM_STATUS;
  assign hit_build = access_address == REG_BUILD;
  assign hit_capture_table[0] = access_address == REG_CAPTURE_TABLE0;
  assign hit_capture_table[1] = access_address == REG_CAPTURE_TABLE1;
  assign hit_dump_base = access_address == REG_DUMP_BASE;
  assign hit_dump_size = access_address == REG_DUMP_SIZE;
  assign hit_dump_limit = access_address == REG_DUMP_LIMIT;
  assign hit_dump_timeout = access_address == REG_DUMP_TIMEOUT;
  assign hit_dump_ptr = access_address == REG_DUMP_PTR;
  assign hit_dump_status = access_address == REG_DUMP_STATUS;

  assign mapped = hit_id || hit_key || hit_lock || hit_boot_status || hit_session_status ||
      hit_session_ctrl || hit_budget || hit_reset_policy || hit_fault_status ||
      hit_fault_class0 || hit_fault_class1 || hit_fault_irq_en || hit_fault_inject ||
      hit_event_status || hit_rq_status || hit_rq_threshold || (|hit_rq_data) || hit_rq_pop ||
      hit_parity_inject || hit_quiesce_cfg || hit_clock_cfg || hit_fuse_ctrl ||
      hit_fuse_status || hit_trim_status || hit_build || (|hit_capture_table) ||
      hit_dump_base || hit_dump_size || hit_dump_limit || hit_dump_timeout || hit_dump_ptr ||
      hit_dump_status;

  assign hit_read_only = hit_id || hit_boot_status || hit_session_status || hit_reset_policy ||
      hit_rq_status || (|hit_rq_data) || hit_fuse_status || hit_trim_status || hit_build ||
      (|hit_capture_table) || hit_dump_status;

  assign hit_absent = (hit_session_ctrl && !ONLINE_EN) ||
      ((hit_fuse_ctrl || hit_fuse_status) && !REPAIR_EN) || (hit_trim_status && !OSC_EN);

  assign hit_protected = !hit_key && !hit_lock;
  assign hit_idle_only = hit_session_ctrl || hit_budget || hit_quiesce_cfg || hit_clock_cfg ||
      hit_dump_base || hit_dump_size || hit_dump_limit || hit_dump_timeout || hit_dump_ptr;

  // on-line start checks
  always_comb begin
    start_refused = 1'b0;
    if (access_data[SESSION_START_BIT]) begin
      if (access_data[ONLINE_TARGET_W-1:0] > ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK)) begin
        start_refused = 1'b1;
      end
      if (access_data[ONLINE_TARGET_W-1:0] == ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK) && !OSC_EN) begin
        start_refused = 1'b1;
      end
    end
  end

  // dump register checks
  // Base plus size is compared in units of the 128-byte slot, against the room
  // that the other register leaves below 2^32. The room comes from registers,
  // and the compares take the APB and debug data before the requester select,
  // so the access path holds no adder.
  assign dump_room_base = {1'b1, DUMP_BLOCK_W'(0)} -
      {1'b0, dump_view.size[AXI_ADDR_W-1:DUMP_ALIGN_W]};
  assign dump_room_size = {1'b1, DUMP_BLOCK_W'(0)} -
      {1'b0, dump_view.base[AXI_ADDR_W-1:DUMP_ALIGN_W]};
  assign apb_past_base = {1'b0, i_pwdata[AXI_ADDR_W-1:DUMP_ALIGN_W]} > dump_room_base;
  assign apb_past_size = {1'b0, i_pwdata[AXI_ADDR_W-1:DUMP_ALIGN_W]} > dump_room_size;
  assign debug_past_base = {1'b0, i_dbg_request.data[AXI_ADDR_W-1:DUMP_ALIGN_W]} > dump_room_base;
  assign debug_past_size = {1'b0, i_dbg_request.data[AXI_ADDR_W-1:DUMP_ALIGN_W]} > dump_room_size;

  always_comb begin
    if (hit_dump_base) begin
      dump_past_end = take_debug ? debug_past_base : apb_past_base;
    end else begin
      dump_past_end = take_debug ? debug_past_size : apb_past_size;
    end

    dump_refused = 1'b0;
    if ((hit_dump_base || hit_dump_size)
        && ((access_data[DUMP_ALIGN_W-1:0] != '0) || dump_past_end)) begin
      dump_refused = 1'b1;
    end
    if (hit_dump_limit && (access_data > DATA_W'(DUMP_LIMIT_MAX))) begin
      dump_refused = 1'b1;
    end
    if (hit_dump_timeout && (access_data[DATA_W-1:DUMP_TIMEOUT_W] != '0)) begin
      dump_refused = 1'b1;
    end
    if (hit_dump_ptr && ((access_data != '0) || i_dump_busy)) begin
      dump_refused = 1'b1;
    end
  end

  // a pop names the head record by its sequence number
  assign pop_refused = empty_view || access_data[RQ_SEQ_W-1:0] != head_seq_view;

  // key writes never fail, a partial strobe counts as a wrong key
  assign write_error = !hit_key && (!mapped || hit_read_only || hit_absent ||
      access_strobe != FULL_STROBE || (locked_view && hit_protected) ||
      (hit_idle_only && !session_idle) || (hit_session_ctrl && start_refused) ||
      (hit_rq_pop && pop_refused) || dump_refused);

  assign access_error = access_write ? write_error : !mapped;
  assign write_accept = write_access && !write_error;

  // read data
  always_comb begin
    read_data = '0;
    if (hit_id) begin
      read_data = ID_VALUE;
    end
    if (hit_lock) begin
      read_data[0] = locked_view;
    end
    if (hit_boot_status) begin
      read_data[0] = i_boot_status.done;
      read_data[1] = i_boot_status.valid;
      read_data[2] = i_boot_status.fallback;
      read_data[3] = i_boot_status.bypass;
      read_data[7:4] = i_boot_status.cause;
      read_data[15:8] = i_boot_status.failed_index;
      read_data[23:16] = i_boot_status.entries;
    end
    if (hit_session_status) begin
      read_data[2:0] = session_state_view;
      read_data[8:4] = session_target_view;
    end
    if (hit_budget) begin
      read_data[BUDGET_W-1:0] = config_view.budget;
    end
    if (hit_reset_policy) begin
      read_data = config_view.reset_policy;
    end
    if (hit_fault_status) begin
      read_data[NUM_FAULT_SRC-1:0] = fault_status_view;
      read_data[INJECT_STATUS_LSB+:2] = inject_status_view;
    end
    if (hit_fault_class0) begin
      read_data = config_view.fault_class[DATA_W-1:0];
    end
    if (hit_fault_class1) begin
      read_data[2*NUM_FAULT_SRC-DATA_W-1:0] = config_view.fault_class[2*NUM_FAULT_SRC-1:DATA_W];
    end
    if (hit_fault_irq_en) begin
      read_data[NUM_FAULT_SRC-1:0] = config_view.fault_irq_enable;
      read_data[IRQ_SESSION_BIT] = config_view.session_irq_enable;
      read_data[IRQ_QUEUE_BIT] = config_view.queue_irq_enable;
    end
    if (hit_event_status) begin
      read_data[0] = session_event_view;
    end
    if (hit_rq_status) begin
      read_data[RQ_LEVEL_W-1:0] = level_view;
      read_data[8] = empty_view;
      read_data[9] = full_view;
      read_data[RQ_SEQ_LSB+:RQ_SEQ_W] = head_seq_view;
    end
    if (hit_rq_threshold) begin
      read_data[RQ_LEVEL_W-1:0] = config_view.queue_threshold;
    end
    for (int word = 0; word < 4; word++) begin
      if (hit_rq_data[word] && !empty_view) begin
        read_data = head_view[DATA_W*word+:DATA_W];
      end
    end
    if (hit_quiesce_cfg) begin
      read_data = {config_view.quiesce_timeout, config_view.quiesce_debounce};
    end
    if (hit_clock_cfg) begin
      read_data = {config_view.clksel_timeout, config_view.lock_timeout};
    end
    if (hit_fuse_ctrl && REPAIR_EN) begin
      read_data[0] = config_view.fuse_program_enable;
    end
    if (hit_fuse_status && REPAIR_EN) begin
      read_data[0] = i_fuse_load_done;
      read_data[15:8] = i_fuse_bad_count;
    end
    if (hit_trim_status && OSC_EN) begin
      read_data[$bits(trim_codes_t)-1:0] = i_trim_codes;
    end
    if (hit_build) begin
      read_data[0] = ONLINE_EN;
      read_data[1] = REPAIR_EN;
      read_data[2] = OSC_EN;
      read_data[15:8] = 8'(NUM_PARTITIONS);
      read_data[23:16] = 8'(NUM_GROUPS);
      read_data[31:24] = 8'(NUM_ENGINES);
    end
    if (hit_dump_base) begin
      read_data = dump_view.base;
    end
    if (hit_dump_size) begin
      read_data = dump_view.size;
    end
    if (hit_dump_limit) begin
      read_data[DUMP_LIMIT_W-1:0] = dump_view.limit;
    end
    if (hit_dump_timeout) begin
      read_data[DUMP_TIMEOUT_W-1:0] = dump_view.timeout;
    end
    if (hit_dump_ptr && !write_dump_ptr_r) begin
      read_data = i_dump_ptr;
    end
    if (hit_dump_status) begin
      read_data[0] = i_dump_busy;
      read_data[1] = i_dump_hung;
      read_data[DUMP_SEQ_LSB+:DUMP_SEQ_W] = i_dump_next_seq;
    end
    for (int word = 0; word < 2; word++) begin
      if (hit_capture_table[word]) begin
        for (int entry = 0; entry < CAPTURE_PER_WORD; entry++) begin
          read_data[8*entry+:$bits(capture_proc_t)] = i_capture_table[CAPTURE_PER_WORD*word+entry];
        end
      end
    end
  end

  // response registers
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      pready_r    <= 1'b0;
      pslverr_r   <= 1'b0;
      prdata_r    <= '0;
      dbg_ready_r <= 1'b0;
      dbg_error_r <= 1'b0;
      dbg_data_r  <= '0;
    end else begin
      pready_r    <= take_apb;
      pslverr_r   <= take_apb && access_error;
      prdata_r    <= take_apb && read_access && mapped ? read_data : '0;
      dbg_ready_r <= take_debug;
      dbg_error_r <= take_debug && access_error;
      dbg_data_r  <= take_debug && read_access && mapped ? read_data : '0;
    end
  end

  assign o_pready = pready_r;
  assign o_pslverr = pslverr_r;
  assign o_prdata = prdata_r;
  assign o_dbg_ready = dbg_ready_r;
  assign o_dbg_response.error = dbg_error_r;
  assign o_dbg_response.data = dbg_data_r;

  // key sequence
  assign key_match_first = access_strobe == FULL_STROBE && access_data == KEY_FIRST;
  assign key_match_second = access_strobe == FULL_STROBE && access_data == KEY_SECOND;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_update_r <= 1'b0;
      key_arm_r    <= 1'b0;
      key_unlock_r <= 1'b0;
      key_fault_r  <= 1'b0;
      lock_set_r   <= 1'b0;
    end else begin
      key_update_r <= write_access;
      key_arm_r <= write_access && hit_key && !key_armed_view && key_match_first;
      key_unlock_r <= write_access && hit_key && key_armed_view && key_match_second;
      key_fault_r  <= write_access && (hit_key ?
          !(key_armed_view ? key_match_second : key_match_first) : key_armed_view);
      lock_set_r <= write_accept && hit_lock && access_data[0];
    end
  end

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      key_armed_r <= 1'b0;
      locked_r    <= 1'b1;
    end else begin
      if (key_update_r) begin
        key_armed_r <= key_arm_r;
      end
      if (lock_set_r) begin
        locked_r <= 1'b1;
      end else if (key_unlock_r) begin
        locked_r <= 1'b0;
      end
    end
  end

  // write strobes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      write_budget_r       <= 1'b0;
      write_fault_class0_r <= 1'b0;
      write_fault_class1_r <= 1'b0;
      write_fault_irq_en_r <= 1'b0;
      write_rq_threshold_r <= 1'b0;
      write_quiesce_cfg_r  <= 1'b0;
      write_clock_cfg_r    <= 1'b0;
      write_fuse_ctrl_r    <= 1'b0;
      write_dump_base_r    <= 1'b0;
      write_dump_size_r    <= 1'b0;
      write_dump_limit_r   <= 1'b0;
      write_dump_timeout_r <= 1'b0;
      write_dump_ptr_r     <= 1'b0;
      pop_r                <= 1'b0;
      parity_flip_r        <= 1'b0;
      fault_clear_r        <= '0;
      inject_set_r         <= '0;
      inject_clear_r       <= '0;
      event_clear_r        <= 1'b0;
      online_cmd_r         <= '0;
    end else begin
      write_budget_r <= write_accept && hit_budget;
      write_fault_class0_r <= write_accept && hit_fault_class0;
      write_fault_class1_r <= write_accept && hit_fault_class1;
      write_fault_irq_en_r <= write_accept && hit_fault_irq_en;
      write_rq_threshold_r <= write_accept && hit_rq_threshold;
      write_quiesce_cfg_r <= write_accept && hit_quiesce_cfg;
      write_clock_cfg_r <= write_accept && hit_clock_cfg;
      write_fuse_ctrl_r <= write_accept && hit_fuse_ctrl;
      write_dump_base_r <= write_accept && hit_dump_base;
      write_dump_size_r <= write_accept && hit_dump_size;
      write_dump_limit_r <= write_accept && hit_dump_limit;
      write_dump_timeout_r <= write_accept && hit_dump_timeout;
      write_dump_ptr_r <= write_accept && hit_dump_ptr;
      pop_r <= write_accept && hit_rq_pop;
      parity_flip_r <= write_accept && hit_parity_inject && access_data[0];
      fault_clear_r <= write_accept && hit_fault_status ? access_data[NUM_FAULT_SRC-1:0] : '0;
      inject_clear_r <= write_accept && hit_fault_status ? access_data[INJECT_STATUS_LSB+:2] : '0;
      inject_set_r <= write_accept && hit_fault_inject ? access_data[1:0] : '0;
      event_clear_r <= write_accept && hit_event_status && access_data[0];
      online_cmd_r.valid <= write_accept && hit_session_ctrl && access_data[SESSION_START_BIT];
      online_cmd_r.target  <= write_accept && hit_session_ctrl && access_data[SESSION_START_BIT] ?
          access_data[ONLINE_TARGET_W-1:0] : '0;
    end
  end

  always_ff @(posedge i_clk) begin
    if (write_access) begin
      write_data_r <= access_data;
    end
  end

  assign o_fault_clear  = fault_clear_r;
  assign o_inject_set   = inject_set_r;
  assign o_inject_clear = inject_clear_r;
  assign o_event_clear  = event_clear_r;
  assign o_online_cmd   = ONLINE_EN ? online_cmd_r : '0;

  // configuration
  // A boot load and a register write never meet on the same field, because
  // the boot-loaded registers refuse writes outside the idle state.
  always_comb begin
    config_view = config_r;
    if (write_budget_r) begin
      config_view.budget = write_data_r[BUDGET_W-1:0];
    end
    if (write_fault_class0_r) begin
      config_view.fault_class[DATA_W-1:0] = write_data_r;
    end
    if (write_fault_class1_r) begin
      config_view.fault_class[2*NUM_FAULT_SRC-1:DATA_W] = write_data_r[2*NUM_FAULT_SRC-DATA_W-1:0];
    end
    if (write_fault_irq_en_r) begin
      config_view.fault_irq_enable   = write_data_r[NUM_FAULT_SRC-1:0];
      config_view.session_irq_enable = write_data_r[IRQ_SESSION_BIT];
      config_view.queue_irq_enable   = write_data_r[IRQ_QUEUE_BIT];
    end
    if (write_rq_threshold_r) begin
      config_view.queue_threshold = write_data_r[RQ_LEVEL_W-1:0];
    end
    if (write_quiesce_cfg_r) begin
      config_view.quiesce_debounce = write_data_r[QUIESCE_DEBOUNCE_W-1:0];
      config_view.quiesce_timeout  = write_data_r[QUIESCE_DEBOUNCE_W+:QUIESCE_TIMEOUT_W];
    end
    if (write_clock_cfg_r) begin
      config_view.lock_timeout   = write_data_r[15:0];
      config_view.clksel_timeout = write_data_r[31:16];
    end
    if (write_fuse_ctrl_r) begin
      config_view.fuse_program_enable = REPAIR_EN && write_data_r[0];
    end
  end

  always_comb begin
    dump_view = dump_r;
    if (write_dump_base_r) begin
      dump_view.base = write_data_r;
    end
    if (write_dump_size_r) begin
      dump_view.size = write_data_r;
    end
    if (write_dump_limit_r) begin
      dump_view.limit = write_data_r[DUMP_LIMIT_W-1:0];
    end
    if (write_dump_timeout_r) begin
      dump_view.timeout = write_data_r[DUMP_TIMEOUT_W-1:0];
    end
  end

  // a read in the cycle of the boot load still returns the old values
  always_comb begin
    dump_nxt   = i_boot_config_valid ? i_boot_config.dump : dump_view;
    config_nxt = config_view;
    if (i_boot_config_valid) begin
      config_nxt.budget           = i_boot_config.budget;
      config_nxt.quiesce_debounce = i_boot_config.quiesce_debounce;
      config_nxt.quiesce_timeout  = i_boot_config.quiesce_timeout;
      config_nxt.lock_timeout     = i_boot_config.lock_timeout;
      config_nxt.clksel_timeout   = i_boot_config.clksel_timeout;
      config_nxt.reset_policy     = i_boot_config.reset_policy;
    end
  end

  assign config_update = write_budget_r || write_fault_class0_r || write_fault_class1_r ||
      write_fault_irq_en_r || write_rq_threshold_r || write_quiesce_cfg_r || write_clock_cfg_r ||
      write_fuse_ctrl_r || write_dump_base_r || write_dump_size_r || write_dump_limit_r ||
      write_dump_timeout_r || i_boot_config_valid;

  // parity
  assign parity_nxt = (config_update ? ^{config_nxt, dump_nxt} : parity_r) ^ parity_flip_r;
  assign mismatch = ^{config_r, dump_r, parity_r};

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      config_r       <= CONFIG_RESET;
      dump_r         <= DUMP_CONFIG_RESET;
      parity_r       <= ^{CONFIG_RESET, DUMP_CONFIG_RESET};
      mismatch_r     <= 1'b0;
      parity_event_r <= 1'b0;
    end else begin
      config_r       <= config_nxt;
      dump_r         <= dump_nxt;
      parity_r       <= parity_nxt;
      mismatch_r     <= mismatch;
      parity_event_r <= mismatch && !mismatch_r;
    end
  end

  assign o_config = config_r;
  assign o_dump_config = dump_r;

  // the pointer restarts with a written 0 and with every boot load
  assign o_dump_ptr_reset = write_dump_ptr_r || i_boot_config_valid;

  always_comb begin
    o_fault_events = '0;
    o_fault_events[FAULT_KEY_SEQUENCE] = key_fault_r;
    o_fault_events[FAULT_PARITY] = parity_event_r;
  end

  // result queue
  mbst_result_queue u_queue (
      .i_clk        (i_clk),
      .i_rst_n      (i_rst_n),
      .i_push_valid (i_push_valid),
      .i_push_record(i_push_record),
      .i_pop        (pop_r),
      .o_head       (rq_head),
      .o_next_record(rq_next_record),
      .o_head_seq   (rq_head_seq),
      .o_level      (rq_level),
      .o_empty      (rq_empty),
      .o_full       (rq_full)
  );

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      queue_alert_r <= 1'b0;
    end else begin
      queue_alert_r <= config_r.queue_threshold != '0 && rq_level >= config_r.queue_threshold;
    end
  end

  assign o_rq_level    = rq_level;
  assign o_queue_alert = queue_alert_r;

`ifndef SYNTHESIS
  // apb completer
  pready_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pready |=> !o_pready);

  pslverr_with_pready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_pslverr |-> o_pready);

  // one wait state, or two when the debug port goes first
  apb_wait_states_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   apb_wait |=> o_pready || (apb_wait && take_apb));

  // the requester holds the access until o_pready
  requester_holds_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   apb_wait |=> i_psel && i_penable && $stable(
      i_paddr
  ) && $stable(
      i_pwrite
  ) && $stable(
      i_pwdata
  ) && $stable(
      i_pstrb
  ));

  // debug port
  dbg_ready_pulse_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_ready |=> !o_dbg_ready);

  dbg_ready_with_valid_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_ready |-> i_dbg_valid);

  dbg_error_with_ready_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_response.error |-> o_dbg_ready);

  // one or two cycles from the request to its answer
  dbg_wait_cycles_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   debug_wait |=> o_dbg_ready || (debug_wait && take_debug));

  // the requester holds the request until o_dbg_ready and drops it after
  dbg_requester_holds_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) debug_wait |=> i_dbg_valid && $stable(
      i_dbg_request
  ));

  dbg_request_ends_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_ready |=> !i_dbg_valid);

  // access selection
  one_access_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(take_apb && take_debug));

  turn_taking_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   apb_wait && debug_wait |-> take_apb == apb_turn_r);

  no_access_in_reset_a :
  assert property (@(posedge i_clk) !i_rst_n |=> !o_pready && !o_dbg_ready && !key_update_r);

  // lock
  locked_config_stable_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   locked_r && !i_boot_config_valid |=> $stable(
      config_r
  ) && $stable(
      dump_r
  ));

  unlock_after_first_key_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) key_unlock_r |-> key_armed_r);

  boot_load_alone_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   i_boot_config_valid |-> !(write_budget_r || write_quiesce_cfg_r ||
                   write_clock_cfg_r || write_dump_base_r || write_dump_size_r ||
                   write_dump_limit_r || write_dump_timeout_r || write_dump_ptr_r));

  online_start_idle_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_online_cmd.valid |-> i_session_state == SESSION_IDLE);

  online_target_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_online_cmd.valid |-> o_online_cmd.target <= ONLINE_TARGET_W'(ONLINE_TARGET_CLOCK));

  if (!ONLINE_EN) begin : g_no_online_check
    no_online_cmd_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_online_cmd.valid);
  end

  if (!REPAIR_EN) begin : g_no_repair_check
    no_fuse_enable_a :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !o_config.fuse_program_enable);
  end

  // an accepted write keeps the dump buffer inside the address space
  dump_buffer_fits_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_dump_base_r || write_dump_size_r |=>
                   {1'b0, o_dump_config.base} + {1'b0, o_dump_config.size} <= {1'b1, AXI_ADDR_W'(0)});

  dump_limit_range_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   write_dump_limit_r |=> 32'(o_dump_config.limit) <= DUMP_LIMIT_MAX);

  dump_ptr_write_zero_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
                   o_dump_ptr_reset && !i_boot_config_valid |-> write_data_r == '0);

  parity_event_a :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) parity_event_r |-> mismatch_r);
`endif

endmodule
