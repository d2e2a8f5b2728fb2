module mbst_march_tb
  import mbst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,
    // the testbench answers the fail stream instead of the repair unit
    input logic i_use_model,

    // slots
    input logic [NUM_ENGINES-1:0] i_start_valid,
    input slot_start_t i_start,
    input logic [NUM_ENGINES-1:0] i_abort,
    output logic [NUM_ENGINES-1:0] o_done_valid,
    input logic [NUM_ENGINES-1:0] i_done_ready,
    output slot_done_t [NUM_ENGINES-1:0] o_done,

    // microcode load
    input logic i_ucode_write,
    input logic [UCODE_ADDR_W-1:0] i_ucode_write_addr,
    input march_instr_t i_ucode_write_data,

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

    // fail stream as seen between the units
    output logic [NUM_ENGINES-1:0] o_fail_valid,
    output logic [NUM_ENGINES-1:0] o_fail_ready,
    output fail_entry_t [NUM_ENGINES-1:0] o_fail,
    output logic [NUM_ENGINES-1:0] o_repair_valid,
    output repair_rsp_t [NUM_ENGINES-1:0] o_repair,

    // testbench answers
    input logic [NUM_ENGINES-1:0] i_model_fail_ready,
    input logic [NUM_ENGINES-1:0] i_model_repair_valid,
    input repair_rsp_t [NUM_ENGINES-1:0] i_model_repair,

    // repair unit status
    output logic o_repair_ready,
    output logic [NUM_GROUPS-1:0] o_rep_shift,
    output logic [NUM_GROUPS-1:0] o_rep_update,
    output fault_vec_t o_fault_events
);

  logic [NUM_ENGINES-1:0] bira_fail_ready;
  logic [NUM_ENGINES-1:0] bira_repair_valid;
  repair_rsp_t [NUM_ENGINES-1:0] bira_repair;
  fault_vec_t march_events;
  fault_vec_t bira_events;
  config_t bira_config;
  logic fuse_ready;
  logic fuse_load_done;
  logic [7:0] fuse_bad_count;
  logic [NUM_GROUPS-1:0] rep_data;
  logic fuse_prog_valid;
  logic [FUSE_W-1:0] fuse_prog_data;

  assign o_fail_ready = i_use_model ? i_model_fail_ready : bira_fail_ready;
  assign o_repair_valid = i_use_model ? i_model_repair_valid : bira_repair_valid;
  assign o_repair = i_use_model ? i_model_repair : bira_repair;
  assign o_fault_events = march_events | bira_events;

  // repair unit ports this testbench does not watch
  logic unused_outputs;
  assign unused_outputs = ^{
    fuse_ready, fuse_load_done, fuse_bad_count, rep_data, fuse_prog_valid, fuse_prog_data
  };

  always_comb begin
    bira_config = '0;
  end

  mbst_march u_march (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_start_valid(i_start_valid),
      .i_start(i_start),
      .i_abort(i_abort),
      .o_done_valid(o_done_valid),
      .i_done_ready(i_done_ready),
      .o_done(o_done),
      .i_ucode_write(i_ucode_write),
      .i_ucode_write_addr(i_ucode_write_addr),
      .i_ucode_write_data(i_ucode_write_data),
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
      .o_fail_valid(o_fail_valid),
      .i_fail_ready(o_fail_ready),
      .o_fail(o_fail),
      .i_repair_valid(o_repair_valid),
      .i_repair(o_repair),
      .o_fault_events(march_events)
  );

  mbst_bira u_bira (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_config(bira_config),
      .i_start_valid(i_use_model ? '0 : i_start_valid),
      .i_start(i_start),
      .i_fail_valid(i_use_model ? '0 : o_fail_valid),
      .o_fail_ready(bira_fail_ready),
      .i_fail(o_fail),
      .o_repair_valid(bira_repair_valid),
      .o_repair(bira_repair),
      .i_fuse_valid(1'b0),
      .o_fuse_ready(fuse_ready),
      .i_fuse_data('0),
      .i_fuse_done(1'b1),
      .i_boot_watchdog_expired(1'b0),
      .o_fuse_load_done(fuse_load_done),
      .o_repair_ready(o_repair_ready),
      .o_fuse_bad_count(fuse_bad_count),
      .o_rep_shift(o_rep_shift),
      .o_rep_data(rep_data),
      .o_rep_update(o_rep_update),
      .o_fuse_prog_valid(fuse_prog_valid),
      .i_fuse_prog_ready(1'b1),
      .o_fuse_prog_data(fuse_prog_data),
      .o_fault_events(bira_events)
  );

endmodule
