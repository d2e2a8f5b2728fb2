module mbst_jtag_dr
  import mbst_pkg::*;
#(
    parameter logic [DBG_IDCODE_W-1:0] JTAG_IDCODE = JTAG_IDCODE_DEFAULT
) (
    input  logic                           i_tck,
    input  logic                           i_tdi,
    input  tap_state_e                     i_state,
    input  logic        [   JTAG_IR_W-1:0] i_instruction,
    output logic                           o_dr_tdo,
    // bridge status
    input  logic                           i_sticky_busy,
    input  logic                           i_outstanding,
    input  dbg_status_e                    i_capture_status,
    input  logic        [  APB_DATA_W-1:0] i_capture_data,
    // bridge commands
    output logic                           o_access_capture,
    output logic                           o_access_update,
    output logic        [DBG_ACCESS_W-1:0] o_access_value,
    output logic                           o_busy_clear
);

  typedef enum logic [1:0] {
    DR_BYPASS,
    DR_IDCODE,
    DR_CTRL,
    DR_ACCESS
  } dr_select_e;

  localparam int LENGTH_W = 8;

  dr_select_e select;
  logic [DBG_ACCESS_W-1:0] capture_value;
  logic [DBG_CTRL_W-1:0] ctrl_value;
  logic [DBG_ACCESS_W-1:0] access_value;
  logic [DBG_ACCESS_W-1:0] shift_r;
  logic [DBG_ACCESS_W-1:0] shift_nxt;

  // instruction decode
  always_comb begin
    case (i_instruction)
      JTAG_IR_IDCODE:     select = DR_IDCODE;
      JTAG_IR_DBG_CTRL:   select = DR_CTRL;
      JTAG_IR_DBG_ACCESS: select = DR_ACCESS;
      JTAG_IR_BYPASS:     select = DR_BYPASS;
      default:            select = DR_BYPASS;
    endcase
  end

  // capture values
  always_comb begin
    ctrl_value                                        = '0;
    ctrl_value[DBG_CTRL_LENGTH_LSB-1:0]               = DBG_VERSION;
    ctrl_value[DBG_CTRL_LENGTH_LSB+:LENGTH_W]         = LENGTH_W'(DBG_ACCESS_W);
    ctrl_value[DBG_CTRL_BUSY_BIT]                     = i_sticky_busy;
    ctrl_value[DBG_CTRL_OUTSTANDING_BIT]              = i_outstanding;

    access_value                                      = '0;
    access_value[DBG_STATUS_LSB+:$bits(dbg_status_e)] = i_capture_status;
    access_value[DBG_DATA_LSB+:APB_DATA_W]            = i_capture_data;
  end

  always_comb begin
    case (select)
      DR_IDCODE: capture_value = DBG_ACCESS_W'(JTAG_IDCODE);
      DR_CTRL:   capture_value = DBG_ACCESS_W'(ctrl_value);
      DR_ACCESS: capture_value = access_value;
      default:   capture_value = '0;
    endcase
  end

  // One shift register serves every data register. Each one is captured
  // before it is shifted, and TDI enters at the top bit of the selected length.
  always_comb begin
    shift_nxt = shift_r >> 1;
    case (select)
      DR_IDCODE: shift_nxt[DBG_IDCODE_W-1] = i_tdi;
      DR_CTRL:   shift_nxt[DBG_CTRL_W-1] = i_tdi;
      DR_ACCESS: shift_nxt[DBG_ACCESS_W-1] = i_tdi;
      default:   shift_nxt[0] = i_tdi;
    endcase
  end

  always_ff @(posedge i_tck) begin
    case (i_state)
      TAP_CAPTURE_DR: shift_r <= capture_value;
      TAP_SHIFT_DR:   shift_r <= shift_nxt;
      default:        ;
    endcase
  end

  assign o_dr_tdo = shift_r[0];

  // bridge commands, taken at the edge that leaves capture or update
  assign o_access_capture = i_state == TAP_CAPTURE_DR && select == DR_ACCESS;
  assign o_access_update = i_state == TAP_UPDATE_DR && select == DR_ACCESS;
  assign o_access_value = shift_r;
  assign o_busy_clear = i_state == TAP_UPDATE_DR && select == DR_CTRL && shift_r[DBG_CTRL_CLEAR_BIT];

`ifndef SYNTHESIS
  read_data_only_when_done :
  assert property (@(posedge i_tck) o_access_capture && i_capture_status != DBG_STATUS_DONE |-> i_capture_data == '0);
`endif

endmodule
