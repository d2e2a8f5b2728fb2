module mbst_regs_cover
  import mbst_pkg::*;
(
  input logic i_clk,
  input logic i_rst_n,
  input logic apb_wait,
  input logic debug_wait,
  input logic take_apb,
  input logic take_debug,
  input logic write_access,
  input logic [APB_DATA_W/8-1:0] access_strobe,
  input logic [APB_DATA_W-1:0] access_data,
  input logic locked_view,
  input logic session_idle,
  input logic hit_dump_base,
  input logic hit_dump_size,
  input logic hit_dump_limit,
  input logic hit_dump_timeout,
  input logic hit_dump_ptr,
  input logic dump_past_end,
  input logic i_dump_busy,
  input logic write_error
);

  localparam int DUMP_ALIGN_W = $clog2(DUMP_SLOT_BYTES);

  // APB and the debug port waiting in the same cycle, each taken first
  cp_regs_meet_apb_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_wait && debug_wait && take_apb);
  cp_regs_meet_debug_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_wait && debug_wait && take_debug);

  // dump register writes refused by their own rule, unlocked and idle
  logic dump_write;
  logic unaligned;

  assign dump_write = write_access && (&access_strobe) && !locked_view && session_idle && write_error;
  assign unaligned = access_data[DUMP_ALIGN_W-1:0] != '0;

  cp_regs_dump_base_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_base && unaligned);
  cp_regs_dump_base_past_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_base && !unaligned && dump_past_end);
  cp_regs_dump_size_unaligned :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_size && unaligned);
  cp_regs_dump_size_past_end :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_size && !unaligned && dump_past_end);
  cp_regs_dump_limit_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_limit && access_data > APB_DATA_W'(DUMP_LIMIT_MAX));
  cp_regs_dump_timeout_high :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_timeout && access_data[APB_DATA_W-1:DUMP_TIMEOUT_W] != '0);
  cp_regs_dump_ptr_nonzero :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_ptr && access_data != '0);
  cp_regs_dump_ptr_busy :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    dump_write && hit_dump_ptr && access_data == '0 && i_dump_busy);

endmodule
