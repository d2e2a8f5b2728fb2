module mbst_jtag
  import mbst_pkg::*;
#(
    parameter logic [31:0] JTAG_IDCODE = JTAG_IDCODE_DEFAULT
) (
    // tck domain
    input  logic          i_tck,
    input  logic          i_tms,
    input  logic          i_tdi,
    input  logic          i_trst_n,
    output logic          o_tdo,
    output logic          o_tdo_en,
    // core domain
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_dbg_en,
    output logic          o_dbg_valid,
    output dbg_request_t  o_dbg_request,
    input  logic          i_dbg_ready,
    input  dbg_response_t i_dbg_response
);

  tap_state_e state;
  logic [JTAG_IR_W-1:0] instruction;
  logic dr_tdo;
  logic access_capture;
  logic access_update;
  logic [DBG_ACCESS_W-1:0] access_value;
  logic busy_clear;
  logic sticky_busy;
  logic outstanding;
  dbg_status_e capture_status;
  logic [APB_DATA_W-1:0] capture_data;
  logic request;
  dbg_request_t request_payload;
  logic ack;
  dbg_answer_t answer;
  logic answer_reset;

  mbst_jtag_tap u_tap (
      .i_tck        (i_tck),
      .i_trst_n     (i_trst_n),
      .i_tms        (i_tms),
      .i_tdi        (i_tdi),
      .i_dr_tdo     (dr_tdo),
      .o_state      (state),
      .o_instruction(instruction),
      .o_tdo        (o_tdo),
      .o_tdo_en     (o_tdo_en)
  );

  mbst_jtag_dr #(
      .JTAG_IDCODE(JTAG_IDCODE)
  ) u_dr (
      .i_tck           (i_tck),
      .i_tdi           (i_tdi),
      .i_state         (state),
      .i_instruction   (instruction),
      .o_dr_tdo        (dr_tdo),
      .i_sticky_busy   (sticky_busy),
      .i_outstanding   (outstanding),
      .i_capture_status(capture_status),
      .i_capture_data  (capture_data),
      .o_access_capture(access_capture),
      .o_access_update (access_update),
      .o_access_value  (access_value),
      .o_busy_clear    (busy_clear)
  );

  mbst_jtag_bridge_tck u_bridge_tck (
      .i_tck            (i_tck),
      .i_trst_n         (i_trst_n),
      .i_tap_reset      (state == TAP_RESET),
      .i_access_capture (access_capture),
      .i_access_update  (access_update),
      .i_access_value   (access_value),
      .i_busy_clear     (busy_clear),
      .o_sticky_busy    (sticky_busy),
      .o_outstanding    (outstanding),
      .o_capture_status (capture_status),
      .o_capture_data   (capture_data),
      .o_request        (request),
      .o_request_payload(request_payload),
      .i_ack            (ack),
      .i_answer         (answer),
      .i_answer_reset   (answer_reset)
  );

  mbst_jtag_bridge_core u_bridge_core (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dbg_en         (i_dbg_en),
      .i_request        (request),
      .i_request_payload(request_payload),
      .o_ack            (ack),
      .o_answer         (answer),
      .o_answer_reset   (answer_reset),
      .o_dbg_valid      (o_dbg_valid),
      .o_dbg_request    (o_dbg_request),
      .i_dbg_ready      (i_dbg_ready),
      .i_dbg_response   (i_dbg_response)
  );

  // parameter checks
  if (!JTAG_IDCODE[0]) begin : g_idcode_check
    $error("mbst_jtag: bit 0 of JTAG_IDCODE must be 1");
  end

endmodule
