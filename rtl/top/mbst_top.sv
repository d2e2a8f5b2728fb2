module mbst_top
  import mbst_pkg::*;
#(
  parameter int NUM_PARTITIONS = mbst_pkg::NUM_PARTITIONS,
  parameter int NUM_CHAINS = mbst_pkg::NUM_CHAINS,
  parameter int MAX_CHAIN_LENGTH = mbst_pkg::MAX_CHAIN_LENGTH,
  parameter int NUM_GROUPS = mbst_pkg::NUM_GROUPS,
  parameter int GROUP_MACROS = mbst_pkg::GROUP_MACROS,
  parameter int NUM_ENGINES = mbst_pkg::NUM_ENGINES,
  parameter int MEM_ADDR_WIDTH = mbst_pkg::MEM_ADDR_WIDTH,
  parameter int MEM_DATA_WIDTH = mbst_pkg::MEM_DATA_WIDTH,
  parameter logic [MACRO_CLASS_W-1:0] MACRO_CLASS = mbst_pkg::MACRO_CLASS_DEFAULT,
  parameter bit ONLINE_EN = 1'b1,
  parameter bit REPAIR_EN = 1'b1,
  parameter bit OSC_EN = 1'b1,
  parameter logic [AXI_ADDR_W-1:0] FLASH_BASE = '0,
  parameter int BOOT_WATCHDOG_CYCLES = 1 << 20,
  parameter int GLOBAL_RESET_CYCLES = 64,
  parameter logic [31:0] JTAG_IDCODE = mbst_pkg::JTAG_IDCODE_DEFAULT
) (
  input logic i_clk,
  input logic i_rst_n,
  input logic i_ref_clk,
  input logic i_ref_rst_n,
  input logic i_osc_clk,
  input logic i_osc_rst_n,
  input logic i_pll_obs_clk,
  input logic i_pll_obs_rst_n,

  // apb completer
  input logic i_psel,
  input logic i_penable,
  input logic i_pwrite,
  input logic [APB_ADDR_W-1:0] i_paddr,
  input logic [APB_DATA_W-1:0] i_pwdata,
  input logic [APB_DATA_W/8-1:0] i_pstrb,
  input logic [2:0] i_pprot,
  output logic [APB_DATA_W-1:0] o_prdata,
  output logic o_pready,
  output logic o_pslverr,

  // axi read manager
  output logic o_arvalid,
  input logic i_arready,
  output logic [AXI_ID_W-1:0] o_arid,
  output logic [AXI_ADDR_W-1:0] o_araddr,
  output logic [7:0] o_arlen,
  output logic [2:0] o_arsize,
  output logic [1:0] o_arburst,
  output logic o_arlock,
  output logic [3:0] o_arcache,
  output logic [2:0] o_arprot,
  input logic i_rvalid,
  output logic o_rready,
  input logic [AXI_ID_W-1:0] i_rid,
  input logic [AXI_DATA_W-1:0] i_rdata,
  input logic [1:0] i_rresp,
  input logic i_rlast,

  // axi write manager
  output logic o_awvalid,
  input logic i_awready,
  output logic [AXI_ID_W-1:0] o_awid,
  output logic [AXI_ADDR_W-1:0] o_awaddr,
  output logic [7:0] o_awlen,
  output logic [2:0] o_awsize,
  output logic [1:0] o_awburst,
  output logic o_awlock,
  output logic [3:0] o_awcache,
  output logic [2:0] o_awprot,
  output logic o_wvalid,
  input logic i_wready,
  output logic [AXI_DATA_W-1:0] o_wdata,
  output logic [AXI_DATA_W/8-1:0] o_wstrb,
  output logic o_wlast,
  input logic i_bvalid,
  output logic o_bready,
  input logic [AXI_ID_W-1:0] i_bid,
  input logic [1:0] i_bresp,

  // scan partitions
  output logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] o_scan_in,
  input logic [NUM_PARTITIONS-1:0][NUM_CHAINS-1:0] i_scan_out,
  output logic [NUM_PARTITIONS-1:0] o_scan_en,
  output logic [NUM_PARTITIONS-1:0] o_shift,
  output logic [NUM_PARTITIONS-1:0] o_cap_req,
  output logic [NUM_PARTITIONS-1:0][PULSE_MASK_W-1:0] o_cap_mask,
  output logic [NUM_PARTITIONS-1:0] o_cap_los,
  input logic [NUM_PARTITIONS-1:0] i_cap_done,
  output logic [NUM_PARTITIONS-1:0] o_clamp,
  output logic [NUM_PARTITIONS-1:0] o_quiesce_req,
  input logic [NUM_PARTITIONS-1:0] i_quiesce_ack,
  output logic [NUM_PARTITIONS-1:0] o_part_rst_req,

  // memory groups
  output logic [NUM_GROUPS-1:0] o_mem_test,
  output logic [NUM_GROUPS-1:0] o_mem_en,
  output logic [NUM_GROUPS-1:0] o_mem_we,
  output logic [NUM_GROUPS-1:0][MACRO_W-1:0] o_mem_sel,
  output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_addr,
  output logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] o_mem_wdata,
  input logic [NUM_GROUPS-1:0][MEM_DATA_WIDTH-1:0] i_mem_rdata,
  output logic [NUM_GROUPS-1:0] o_mem_rd,
  output logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] o_mem_rd_addr,
  output logic [NUM_GROUPS-1:0] o_mem_plane,
  output logic [NUM_GROUPS-1:0] o_mem_search,
  input logic [NUM_GROUPS-1:0] i_mem_hit,
  input logic [NUM_GROUPS-1:0] i_mem_multi_hit,
  input logic [NUM_GROUPS-1:0][MEM_ADDR_WIDTH-1:0] i_mem_hit_index,
  output logic [NUM_GROUPS-1:0] o_rep_shift,
  output logic [NUM_GROUPS-1:0] o_rep_data,
  output logic [NUM_GROUPS-1:0] o_rep_update,

  // clocks and trim
  output logic o_pll_req,
  input logic i_pll_lock,
  output logic o_clk_sel_req,
  input logic i_clk_sel_ack,
  output logic [COARSE_W-1:0] o_trim_coarse,
  output logic [FINE_W-1:0] o_trim_fine,
  output logic [TEMP_W-1:0] o_trim_temp,

  // fuses
  input logic i_fuse_valid,
  output logic o_fuse_ready,
  input logic [FUSE_W-1:0] i_fuse_data,
  input logic i_fuse_done,
  input logic [COARSE_W+FINE_W+TEMP_W-1:0] i_fuse_trim,
  output logic o_fuse_prog_valid,
  input logic i_fuse_prog_ready,
  output logic [FUSE_W-1:0] o_fuse_prog_data,

  // faults
  output logic o_fault_rec,
  output logic o_fault_unrec,
  output logic o_irq,
  output logic o_global_rst_req,

  // jtag
  input logic i_tck,
  input logic i_tms,
  input logic i_tdi,
  input logic i_trst_n,
  input logic i_dbg_en,
  output logic o_tdo,
  output logic o_tdo_en
);

  // configuration and status
  config_t config_r;
  online_cmd_t online_cmd;
  fault_vec_t fault_clear;
  fault_vec_t fault_status;
  logic [1:0] inject_set;
  logic [1:0] inject_clear;
  logic [1:0] inject_status;
  logic event_clear;
  logic session_event;
  logic queue_alert;
  boot_status_t boot_status;
  logic boot_config_valid;
  boot_config_t boot_config;
  session_state_e session_state;
  logic [ONLINE_TARGET_W-1:0] session_target;
  logic push_valid;
  result_record_t push_record;
  logic [RQ_LEVEL_W-1:0] rq_level;
  trim_codes_t trim_codes;

  // fault events per unit
  fault_vec_t regs_events;
  fault_vec_t boot_events;
  fault_vec_t sched_events;
  fault_vec_t part_events;
  fault_vec_t clk_events;
  fault_vec_t march_events;
  fault_vec_t bira_events;
  fault_vec_t osc_events;
  fault_vec_t dump_events;

  // boot loads
  logic sched_write;
  logic [ENTRY_W-1:0] sched_write_index;
  test_desc_t sched_write_desc;
  logic sig_write;
  logic [SIG_ADDR_W-1:0] sig_write_addr;
  logic [MISR_W-1:0] sig_write_data;
  logic seed_write;
  logic [SEED_ADDR_W-1:0] seed_write_addr;
  logic [PRPG_W-1:0] seed_write_data;
  logic ucode_write;
  logic [UCODE_ADDR_W-1:0] ucode_write_addr;
  march_instr_t ucode_write_data;
  logic xmask_write;
  logic [PART_W-1:0] xmask_write_partition;
  logic [NUM_CHAINS-1:0] xmask_write_data;
  logic range_write;
  logic [RANGE_IDX_W-1:0] range_write_index;
  range_entry_t range_write_data;
  logic trim_table_write;
  logic [TRIM_TABLE_ENTRIES*TEMP_W-1:0] trim_table_data;
  capture_table_t capture_table;
  logic boot_watchdog_expired;

  // slots
  logic [NUM_SLOTS-1:0] start_valid;
  slot_start_t start;
  logic [NUM_SLOTS-1:0] abort;
  logic [NUM_SLOTS-1:0] done_valid;
  logic [NUM_SLOTS-1:0] done_ready;
  slot_done_t [NUM_SLOTS-1:0] done;
  logic [NUM_SLOTS-1:0] watchdog_expired;

  // session and partitions
  logic [NUM_PARTITIONS-1:0] window_request;
  logic [NUM_PARTITIONS-1:0] window_open;
  logic [NUM_PARTITIONS-1:0] partition_busy;
  logic [NUM_PARTITIONS-1:0] partition_failed;
  logic [NUM_PARTITIONS-1:0] partition_tested;
  logic [NUM_PARTITIONS-1:0] quiesce_lost;
  logic [NUM_PARTITIONS-1:0] quiesce_timeout;
  logic session_online;
  logic session_end;
  logic release_done;
  logic session_done;

  // clocks and capture
  logic [NUM_PARTITIONS-1:0] at_speed;
  logic [NUM_PARTITIONS-1:0] capture_req;
  logic [NUM_PARTITIONS-1:0][PULSE_MASK_W-1:0] capture_mask;
  logic [NUM_PARTITIONS-1:0] capture_los;
  logic [NUM_PARTITIONS-1:0] launch_sample;
  logic [NUM_PARTITIONS-1:0] launch_absorb;
  logic [NUM_PARTITIONS-1:0] capture_ack;
  logic [NUM_PARTITIONS-1:0] capture_busy;
  logic [NUM_PARTITIONS-1:0] capture_stuck;
  logic clock_ready;
  logic pll_ready;
  logic osc_pll_need;
  logic lock_lost;
  logic lock_timeout;
  logic clksel_timeout;

  // lbist channels
  logic [NUM_PARTITIONS-1:0] absorb;
  logic [NUM_PARTITIONS-1:0] response_end;
  logic [NUM_PARTITIONS-1:0] channel_stop;
  logic [NUM_PARTITIONS-1:0] resp_fail;
  logic [NUM_PARTITIONS-1:0] resp_pass;
  lbist_detail_t [NUM_PARTITIONS-1:0] resp_result;

  // march to repair
  logic [NUM_ENGINES-1:0] fail_valid;
  logic [NUM_ENGINES-1:0] fail_ready;
  fail_entry_t [NUM_ENGINES-1:0] fail;
  logic [NUM_ENGINES-1:0] repair_valid;
  repair_rsp_t [NUM_ENGINES-1:0] repair;
  logic fuse_load_done;
  logic repair_ready;
  logic [7:0] fuse_bad_count;

  // scan dumps
  dump_config_t dump_config;
  logic dump_ptr_reset;
  logic [AXI_ADDR_W-1:0] dump_ptr;
  logic dump_busy;
  logic dump_hung;
  logic [DUMP_SEQ_W-1:0] dump_next_seq;
  logic dump_arm_valid;
  logic [PART_W-1:0] dump_arm_partition;
  logic [PATTERN_W-1:0] dump_arm_interval;
  logic [NUM_PARTITIONS-1:0] dump_pending;
  dump_result_t [NUM_PARTITIONS-1:0] dump_result;
  logic dump_end_request;
  logic dump_end_clear;
  logic [NUM_PARTITIONS-1:0] dump_hold;
  logic [NUM_PARTITIONS-1:0] lbist_held;
  logic [PART_W-1:0] raw_select;
  logic [NUM_PARTITIONS-1:0] raw_valid;
  logic [NUM_CHAINS-1:0] raw_word;

  // debug access
  logic dbg_valid;
  dbg_request_t dbg_request;
  logic dbg_ready;
  dbg_response_t dbg_response;

  mbst_jtag #(
    .JTAG_IDCODE(JTAG_IDCODE)
  ) u_jtag (
    .i_tck(i_tck),
    .i_tms(i_tms),
    .i_tdi(i_tdi),
    .i_trst_n(i_trst_n),
    .o_tdo(o_tdo),
    .o_tdo_en(o_tdo_en),
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_dbg_en(i_dbg_en),
    .o_dbg_valid(dbg_valid),
    .o_dbg_request(dbg_request),
    .i_dbg_ready(dbg_ready),
    .i_dbg_response(dbg_response)
  );

  mbst_regs #(
    .ONLINE_EN(ONLINE_EN),
    .REPAIR_EN(REPAIR_EN),
    .OSC_EN(OSC_EN)
  ) u_regs (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_psel(i_psel),
    .i_penable(i_penable),
    .i_pwrite(i_pwrite),
    .i_paddr(i_paddr),
    .i_pwdata(i_pwdata),
    .i_pstrb(i_pstrb),
    .i_pprot(i_pprot),
    .o_prdata(o_prdata),
    .o_pready(o_pready),
    .o_pslverr(o_pslverr),
    .i_dbg_valid(dbg_valid),
    .i_dbg_request(dbg_request),
    .o_dbg_ready(dbg_ready),
    .o_dbg_response(dbg_response),
    .o_config(config_r),
    .o_online_cmd(online_cmd),
    .o_fault_clear(fault_clear),
    .o_inject_set(inject_set),
    .o_inject_clear(inject_clear),
    .o_event_clear(event_clear),
    .o_queue_alert(queue_alert),
    .i_fault_status(fault_status),
    .i_inject_status(inject_status),
    .i_session_event(session_event),
    .i_boot_status(boot_status),
    .i_boot_config_valid(boot_config_valid),
    .i_boot_config(boot_config),
    .i_session_state(session_state),
    .i_session_target(session_target),
    .i_push_valid(push_valid),
    .i_push_record(push_record),
    .o_rq_level(rq_level),
    .i_fuse_load_done(fuse_load_done),
    .i_fuse_bad_count(fuse_bad_count),
    .i_trim_codes(trim_codes),
    .i_capture_table(capture_table),
    .o_dump_config(dump_config),
    .o_dump_ptr_reset(dump_ptr_reset),
    .i_dump_ptr(dump_ptr),
    .i_dump_busy(dump_busy),
    .i_dump_hung(dump_hung),
    .i_dump_next_seq(dump_next_seq),
    .o_fault_events(regs_events)
  );

  mbst_boot #(
    .ONLINE_EN(ONLINE_EN),
    .REPAIR_EN(REPAIR_EN),
    .OSC_EN(OSC_EN),
    .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
    .FLASH_BASE(FLASH_BASE)
  ) u_boot (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .o_arvalid(o_arvalid),
    .i_arready(i_arready),
    .o_arid(o_arid),
    .o_araddr(o_araddr),
    .o_arlen(o_arlen),
    .o_arsize(o_arsize),
    .o_arburst(o_arburst),
    .o_arlock(o_arlock),
    .o_arcache(o_arcache),
    .o_arprot(o_arprot),
    .i_rvalid(i_rvalid),
    .o_rready(o_rready),
    .i_rid(i_rid),
    .i_rdata(i_rdata),
    .i_rresp(i_rresp),
    .i_rlast(i_rlast),
    .i_watchdog_expired(boot_watchdog_expired),
    .o_sched_write(sched_write),
    .o_sched_write_index(sched_write_index),
    .o_sched_write_desc(sched_write_desc),
    .o_sig_write(sig_write),
    .o_sig_write_addr(sig_write_addr),
    .o_sig_write_data(sig_write_data),
    .o_seed_write(seed_write),
    .o_seed_write_addr(seed_write_addr),
    .o_seed_write_data(seed_write_data),
    .o_ucode_write(ucode_write),
    .o_ucode_write_addr(ucode_write_addr),
    .o_ucode_write_data(ucode_write_data),
    .o_xmask_write(xmask_write),
    .o_xmask_write_partition(xmask_write_partition),
    .o_xmask_write_data(xmask_write_data),
    .o_range_write(range_write),
    .o_range_write_index(range_write_index),
    .o_range_write_data(range_write_data),
    .o_trim_table_write(trim_table_write),
    .o_trim_table_data(trim_table_data),
    .o_capture_table(capture_table),
    .o_boot_status(boot_status),
    .o_boot_config_valid(boot_config_valid),
    .o_boot_config(boot_config),
    .o_fault_events(boot_events)
  );

  mbst_sched #(
    .ONLINE_EN(ONLINE_EN),
    .REPAIR_EN(REPAIR_EN),
    .OSC_EN(OSC_EN)
  ) u_sched (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(config_r),
    .i_online_cmd(online_cmd),
    .i_sched_write(sched_write),
    .i_sched_write_index(sched_write_index),
    .i_sched_write_desc(sched_write_desc),
    .i_boot_status(boot_status),
    .i_repair_ready(repair_ready),
    .o_start_valid(start_valid),
    .o_start(start),
    .o_abort(abort),
    .i_done_valid(done_valid),
    .o_done_ready(done_ready),
    .i_done(done),
    .i_watchdog_expired(watchdog_expired),
    .i_lock_lost(lock_lost),
    .i_lock_timeout(lock_timeout),
    .i_clksel_timeout(clksel_timeout),
    .i_quiesce_lost(quiesce_lost),
    .i_quiesce_timeout(quiesce_timeout),
    .i_capture_stuck(capture_stuck),
    .o_window_request(window_request),
    .i_window_open(window_open),
    .o_partition_busy(partition_busy),
    .o_session_online(session_online),
    .o_session_end(session_end),
    .o_partition_failed(partition_failed),
    .o_partition_tested(partition_tested),
    .i_release_done(release_done),
    .o_push_valid(push_valid),
    .o_push_record(push_record),
    .i_rq_level(rq_level),
    .o_session_state(session_state),
    .o_session_target(session_target),
    .o_session_done(session_done),
    .o_dump_arm_valid(dump_arm_valid),
    .o_dump_arm_partition(dump_arm_partition),
    .o_dump_arm_interval(dump_arm_interval),
    .i_dump_pending(dump_pending),
    .i_dump_result(dump_result),
    .o_dump_end_request(dump_end_request),
    .i_dump_end_clear(dump_end_clear),
    .o_fault_events(sched_events)
  );

  mbst_fault #(
    .BOOT_WATCHDOG_CYCLES(BOOT_WATCHDOG_CYCLES)
  ) u_fault (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(config_r),
    .i_boot_done(boot_status.done),
    .i_fuse_load_done(fuse_load_done),
    .o_boot_watchdog_expired(boot_watchdog_expired),
    .i_start_valid(start_valid),
    .i_start(start),
    .i_done_valid(done_valid),
    .o_watchdog_expired(watchdog_expired),
    .i_lbist_held(lbist_held),
    .i_regs_events(regs_events),
    .i_boot_events(boot_events),
    .i_sched_events(sched_events),
    .i_part_events(part_events),
    .i_clk_events(clk_events),
    .i_march_events(march_events),
    .i_bira_events(bira_events),
    .i_osc_events(osc_events),
    .i_dump_events(dump_events),
    .i_fault_clear(fault_clear),
    .i_inject_set(inject_set),
    .i_inject_clear(inject_clear),
    .i_event_clear(event_clear),
    .i_session_done(session_done),
    .i_queue_alert(queue_alert),
    .o_fault_status(fault_status),
    .o_inject_status(inject_status),
    .o_session_event(session_event),
    .o_fault_rec(o_fault_rec),
    .o_fault_unrec(o_fault_unrec),
    .o_irq(o_irq)
  );

  mbst_part #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .ONLINE_EN(ONLINE_EN),
    .GLOBAL_RESET_CYCLES(GLOBAL_RESET_CYCLES)
  ) u_part (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(config_r),
    .i_session_online(session_online),
    .i_window_request(window_request),
    .o_window_open(window_open),
    .i_partition_busy(partition_busy),
    .i_capture_stuck(capture_stuck),
    .i_session_end(session_end),
    .i_partition_failed(partition_failed),
    .i_partition_tested(partition_tested),
    .o_release_done(release_done),
    .i_quiesce_ack(i_quiesce_ack),
    .o_quiesce_req(o_quiesce_req),
    .o_clamp(o_clamp),
    .o_part_rst_req(o_part_rst_req),
    .o_global_rst_req(o_global_rst_req),
    .o_quiesce_lost(quiesce_lost),
    .o_quiesce_timeout(quiesce_timeout),
    .o_fault_events(part_events)
  );

  mbst_clk #(
    .NUM_PARTITIONS(NUM_PARTITIONS)
  ) u_clk (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(config_r),
    .o_pll_req(o_pll_req),
    .i_pll_lock(i_pll_lock),
    .o_clk_sel_req(o_clk_sel_req),
    .i_clk_sel_ack(i_clk_sel_ack),
    .i_at_speed(at_speed),
    .i_osc_pll_need(osc_pll_need),
    .o_clock_ready(clock_ready),
    .o_pll_ready(pll_ready),
    .i_capture_req(capture_req),
    .i_capture_mask(capture_mask),
    .i_capture_los(capture_los),
    .o_launch_sample(launch_sample),
    .o_capture_ack(capture_ack),
    .o_capture_busy(capture_busy),
    .o_capture_stuck(capture_stuck),
    .o_cap_req(o_cap_req),
    .o_cap_mask(o_cap_mask),
    .o_cap_los(o_cap_los),
    .i_cap_done(i_cap_done),
    .o_lock_lost(lock_lost),
    .o_lock_timeout(lock_timeout),
    .o_clksel_timeout(clksel_timeout),
    .o_fault_events(clk_events)
  );

  mbst_prpg #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .NUM_CHAINS(NUM_CHAINS),
    .MAX_CHAIN_LENGTH(MAX_CHAIN_LENGTH)
  ) u_prpg (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start_valid(start_valid[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .i_start(start),
    .i_abort(abort[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .o_done_valid(done_valid[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .i_done_ready(done_ready[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .o_done(done[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .o_scan_in(o_scan_in),
    .o_scan_en(o_scan_en),
    .o_shift(o_shift),
    .o_absorb(absorb),
    .o_response_end(response_end),
    .o_channel_stop(channel_stop),
    .i_resp_fail(resp_fail),
    .i_resp_pass(resp_pass),
    .i_resp_result(resp_result),
    .o_capture_req(capture_req),
    .o_capture_mask(capture_mask),
    .o_capture_los(capture_los),
    .o_launch_absorb(launch_absorb),
    .i_capture_table(capture_table),
    .i_capture_ack(capture_ack),
    .i_capture_busy(capture_busy),
    .i_capture_stuck(capture_stuck),
    .o_at_speed(at_speed),
    .i_clock_ready(clock_ready),
    .i_hold(dump_hold),
    .o_held(lbist_held),
    .i_seed_write(seed_write),
    .i_seed_write_addr(seed_write_addr),
    .i_seed_write_data(seed_write_data)
  );

  mbst_resp #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .NUM_CHAINS(NUM_CHAINS)
  ) u_resp (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start_valid(start_valid[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .i_start(start),
    .i_scan_out(i_scan_out),
    .i_absorb(absorb),
    .i_response_end(response_end),
    .i_channel_stop(channel_stop),
    .i_launch_sample(launch_sample),
    .i_launch_absorb(launch_absorb),
    .o_resp_fail(resp_fail),
    .o_resp_pass(resp_pass),
    .o_resp_result(resp_result),
    .i_raw_select(raw_select),
    .o_raw_valid(raw_valid),
    .o_raw_word(raw_word),
    .i_sig_write(sig_write),
    .i_sig_write_addr(sig_write_addr),
    .i_sig_write_data(sig_write_data),
    .i_xmask_write(xmask_write),
    .i_xmask_write_partition(xmask_write_partition),
    .i_xmask_write_data(xmask_write_data),
    .i_range_write(range_write),
    .i_range_write_index(range_write_index),
    .i_range_write_data(range_write_data)
  );

  mbst_dump #(
    .NUM_PARTITIONS(NUM_PARTITIONS),
    .NUM_CHAINS(NUM_CHAINS)
  ) u_dump (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(dump_config),
    .i_ptr_reset(dump_ptr_reset),
    .o_ptr(dump_ptr),
    .o_busy(dump_busy),
    .o_hung(dump_hung),
    .o_next_seq(dump_next_seq),
    .i_arm_valid(dump_arm_valid),
    .i_arm_partition(dump_arm_partition),
    .i_arm_interval(dump_arm_interval),
    .i_start_valid(start_valid[SLOT_LBIST_BASE+:NUM_PARTITIONS]),
    .i_start(start),
    .o_pending(dump_pending),
    .o_result(dump_result),
    .i_end_request(dump_end_request),
    .o_end_clear(dump_end_clear),
    .o_hold(dump_hold),
    .i_held(lbist_held),
    .i_channel_stop(channel_stop),
    .o_raw_select(raw_select),
    .i_raw_valid(raw_valid),
    .i_raw_word(raw_word),
    .o_awvalid(o_awvalid),
    .i_awready(i_awready),
    .o_awid(o_awid),
    .o_awaddr(o_awaddr),
    .o_awlen(o_awlen),
    .o_awsize(o_awsize),
    .o_awburst(o_awburst),
    .o_awlock(o_awlock),
    .o_awcache(o_awcache),
    .o_awprot(o_awprot),
    .o_wvalid(o_wvalid),
    .i_wready(i_wready),
    .o_wdata(o_wdata),
    .o_wstrb(o_wstrb),
    .o_wlast(o_wlast),
    .i_bvalid(i_bvalid),
    .o_bready(o_bready),
    .i_bid(i_bid),
    .i_bresp(i_bresp),
    .o_fault_events(dump_events)
  );

  mbst_march #(
    .NUM_GROUPS(NUM_GROUPS),
    .NUM_ENGINES(NUM_ENGINES),
    .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
    .MEM_DATA_WIDTH(MEM_DATA_WIDTH),
    .MACRO_CLASS(MACRO_CLASS)
  ) u_march (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_start_valid(start_valid[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .i_start(start),
    .i_abort(abort[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .o_done_valid(done_valid[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .i_done_ready(done_ready[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .o_done(done[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .i_ucode_write(ucode_write),
    .i_ucode_write_addr(ucode_write_addr),
    .i_ucode_write_data(ucode_write_data),
    .o_mem_test(o_mem_test),
    .o_mem_en(o_mem_en),
    .o_mem_we(o_mem_we),
    .o_mem_sel(o_mem_sel),
    .o_mem_addr(o_mem_addr),
    .o_mem_wdata(o_mem_wdata),
    .i_mem_rdata(i_mem_rdata),
    .o_mem_rd(o_mem_rd),
    .o_mem_rd_addr(o_mem_rd_addr),
    .o_mem_plane(o_mem_plane),
    .o_mem_search(o_mem_search),
    .i_mem_hit(i_mem_hit),
    .i_mem_multi_hit(i_mem_multi_hit),
    .i_mem_hit_index(i_mem_hit_index),
    .o_fail_valid(fail_valid),
    .i_fail_ready(fail_ready),
    .o_fail(fail),
    .i_repair_valid(repair_valid),
    .i_repair(repair),
    .o_fault_events(march_events)
  );

  mbst_bira #(
    .REPAIR_EN(REPAIR_EN),
    .MACRO_CLASS(MACRO_CLASS),
    .NUM_GROUPS(NUM_GROUPS),
    .GROUP_MACROS(GROUP_MACROS),
    .NUM_ENGINES(NUM_ENGINES),
    .MEM_ADDR_WIDTH(MEM_ADDR_WIDTH),
    .MEM_DATA_WIDTH(MEM_DATA_WIDTH)
  ) u_bira (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_config(config_r),
    .i_start_valid(start_valid[SLOT_ENGINE_BASE+:NUM_ENGINES]),
    .i_start(start),
    .i_fail_valid(fail_valid),
    .o_fail_ready(fail_ready),
    .i_fail(fail),
    .o_repair_valid(repair_valid),
    .o_repair(repair),
    .i_fuse_valid(i_fuse_valid),
    .o_fuse_ready(o_fuse_ready),
    .i_fuse_data(i_fuse_data),
    .i_fuse_done(i_fuse_done),
    .i_boot_watchdog_expired(boot_watchdog_expired),
    .o_fuse_load_done(fuse_load_done),
    .o_repair_ready(repair_ready),
    .o_fuse_bad_count(fuse_bad_count),
    .o_rep_shift(o_rep_shift),
    .o_rep_data(o_rep_data),
    .o_rep_update(o_rep_update),
    .o_fuse_prog_valid(o_fuse_prog_valid),
    .i_fuse_prog_ready(i_fuse_prog_ready),
    .o_fuse_prog_data(o_fuse_prog_data),
    .o_fault_events(bira_events)
  );

  mbst_osc #(
    .OSC_EN(OSC_EN)
  ) u_osc (
    .i_clk(i_clk),
    .i_rst_n(i_rst_n),
    .i_ref_clk(i_ref_clk),
    .i_ref_rst_n(i_ref_rst_n),
    .i_osc_clk(i_osc_clk),
    .i_osc_rst_n(i_osc_rst_n),
    .i_pll_obs_clk(i_pll_obs_clk),
    .i_pll_obs_rst_n(i_pll_obs_rst_n),
    .i_start_valid(start_valid[SLOT_OSC]),
    .i_start(start),
    .i_abort(abort[SLOT_OSC]),
    .o_done_valid(done_valid[SLOT_OSC]),
    .i_done_ready(done_ready[SLOT_OSC]),
    .o_done(done[SLOT_OSC]),
    .i_trim_table_write(trim_table_write),
    .i_trim_table_data(trim_table_data),
    .i_fuse_trim(i_fuse_trim),
    .i_fuse_load_done(fuse_load_done),
    .o_trim_codes(trim_codes),
    .o_pll_need(osc_pll_need),
    .i_pll_ready(pll_ready),
    .i_lock_timeout(lock_timeout),
    .i_lock_lost(lock_lost),
    .o_fault_events(osc_events)
  );

  assign o_trim_coarse = trim_codes.coarse;
  assign o_trim_fine = trim_codes.fine;
  assign o_trim_temp = trim_codes.temp;

  // parameter checks
  function automatic bit reserved_class_found();
    for (int position = 0; position < MACRO_CLASS_W / 2; position++) begin
      if (MACRO_CLASS[2*position+:2] == 2'd3) begin
        return 1'b1;
      end
    end
    return 1'b0;
  endfunction

  if (reserved_class_found()) begin : g_class_check
    $error("mbst_top: MACRO_CLASS holds the reserved class 3");
  end

`ifndef SYNTHESIS
  // A shift strobe or a new capture request can still follow a falling quiesce
  // acknowledge by up to three synchronizer cycles plus the loss event, the
  // slot abort and the channel stop. One cycle of margin is added.
  localparam int QUIESCE_LOSS_CYCLES = 7;
  localparam int ACK_LOW_W = $clog2(QUIESCE_LOSS_CYCLES + 1);
  localparam logic [ACK_LOW_W-1:0] ACK_LOW_LIMIT = ACK_LOW_W'(QUIESCE_LOSS_CYCLES);

  // consecutive cycles of a low acknowledge, saturating
  logic [NUM_PARTITIONS-1:0][ACK_LOW_W-1:0] ack_low_r;

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_ack_low
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        ack_low_r[p] <= ACK_LOW_LIMIT;
      end else if (i_quiesce_ack[p]) begin
        ack_low_r[p] <= '0;
      end else if (ack_low_r[p] != ACK_LOW_LIMIT) begin
        ack_low_r[p] <= ack_low_r[p] + 1'b1;
      end
    end
  end

  // no transfer is accepted in reset, from the second cycle of reset on
  core_reset_quiet :
  assert property (@(posedge i_clk) !i_rst_n ##1 !i_rst_n |->
    !o_pready && !o_arvalid && !o_rready && !o_awvalid && !o_wvalid && !o_bready &&
      !o_fuse_ready && o_mem_en == '0 && o_shift == '0 && o_rep_shift == '0);

  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_partition_checks
    logic scan_active;

    assign scan_active = o_shift[p] || o_scan_en[p] || o_cap_req[p];

    scan_with_clamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) scan_active |-> o_clamp[p]);

    online_scan_with_ack :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quiesce_req[p] && (o_shift[p] || $rose(
        o_cap_req[p]
    )) |-> ack_low_r[p] < ACK_LOW_LIMIT);

    leave_through_reset :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        o_clamp[p]
    ) |-> o_part_rst_req[p]);

    quiesce_drop_unclamped :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) $fell(
        o_quiesce_req[p]
    ) |-> !o_clamp[p]);
  end

  // scan enable and launch word of both launch modes
  for (genvar p = 0; p < NUM_PARTITIONS; p++) begin : g_capture_checks
    capture_fields_with_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_req[p] ? o_cap_mask[p] != '0 : o_cap_mask[p] == '0 && !o_cap_los[p]);

    loc_scan_enable_low :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_req[p] && !capture_los[p] |-> !o_scan_en[p]);

    loc_scan_enable_before_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      $rose(o_cap_req[p]) && !o_cap_los[p] |-> $past(!o_scan_en[p]));

    los_scan_enable_high :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      capture_req[p] && capture_los[p] |-> o_scan_en[p] && !o_shift[p]);

    los_launch_word_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_cap_req[p] && o_cap_los[p] |-> $stable(o_scan_in[p]));

    launch_sample_at_request :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      launch_sample[p] |=> $rose(o_cap_req[p]) && o_cap_los[p]);
  end

  // group g lies inside partition g
  for (genvar g = 0; g < NUM_GROUPS && g < NUM_PARTITIONS; g++) begin : g_group_checks
    lbist_off_while_mbist :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_mem_test[g] |-> !o_shift[g] && !o_scan_en[g] && !o_cap_req[g]);

    online_mbist_with_clamp :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      o_quiesce_req[g] && (o_mem_en[g] || o_rep_shift[g]) |-> o_clamp[g]);
  end
`endif

endmodule
