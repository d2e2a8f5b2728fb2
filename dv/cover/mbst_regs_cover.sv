module mbst_regs_cover (
  input logic i_clk,
  input logic i_rst_n,
  input logic apb_wait,
  input logic debug_wait,
  input logic take_apb,
  input logic take_debug
);

  // APB and the debug port waiting in the same cycle, each taken first
  cp_regs_meet_apb_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_wait && debug_wait && take_apb);
  cp_regs_meet_debug_first :
  cover property (@(posedge i_clk) disable iff (!i_rst_n)
    apb_wait && debug_wait && take_debug);

endmodule
