module mbst_jtag_cover
  import mbst_pkg::*;
(
  input logic i_tck,
  input logic i_trst_n,
  input logic i_clk,
  input logic i_rst_n,
  input tap_state_e state,
  input logic access_capture,
  input dbg_status_e capture_status,
  input logic request,
  input logic ack,
  input logic outstanding,
  input logic o_dbg_valid
);

  logic raised;
  logic acknowledged;
  logic answered;
  logic tck_reset;

  // handshake phases: the request is up and the core has not taken it, the
  // core has taken it and the tck side has not taken the answer, or the
  // answer is taken and the acknowledge not yet seen low
  assign raised = request && !o_dbg_valid && !ack;
  assign acknowledged = request && (o_dbg_valid || ack);
  assign answered = !request && outstanding;
  assign tck_reset = state == TAP_RESET;

  // status captured into DBG_ACCESS
  cp_dbg_status_none :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_NONE);
  cp_dbg_status_done :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_DONE);
  cp_dbg_status_error :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_ERROR);
  cp_dbg_status_busy :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_BUSY);
  cp_dbg_status_disabled :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_DISABLED);
  cp_dbg_status_reset :
  cover property (@(posedge i_tck) disable iff (!i_trst_n)
    access_capture && capture_status == DBG_STATUS_RESET);

  // tck resets in each phase, by TRST or by TMS, sampled on the core clock
  // because TRST may fall with TCK stopped
  cp_dbg_tck_reset_raised :
  cover property (@(posedge i_clk)
    tck_reset && !$past(tck_reset) && $past(raised));
  cp_dbg_tck_reset_acknowledged :
  cover property (@(posedge i_clk)
    tck_reset && !$past(tck_reset) && $past(acknowledged));
  cp_dbg_tck_reset_answered :
  cover property (@(posedge i_clk)
    tck_reset && !$past(tck_reset) && $past(answered));

  // core resets in each phase
  cp_dbg_core_reset_raised :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(raised));
  cp_dbg_core_reset_acknowledged :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(acknowledged));
  cp_dbg_core_reset_answered :
  cover property (@(posedge i_clk)
    !i_rst_n && $past(i_rst_n) && $past(answered));

endmodule
