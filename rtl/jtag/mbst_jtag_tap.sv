module mbst_jtag_tap
  import mbst_pkg::*;
(
    input  logic                       i_tck,
    input  logic                       i_trst_n,
    input  logic                       i_tms,
    input  logic                       i_tdi,
    input  logic                       i_dr_tdo,
    output tap_state_e                 o_state,
    output logic       [JTAG_IR_W-1:0] o_instruction,
    output logic                       o_tdo,
    output logic                       o_tdo_en
);

  tap_state_e state_r;
  tap_state_e state_nxt;
  logic [JTAG_IR_W-1:0] ir_shift_r;
  logic [JTAG_IR_W-1:0] ir_r;
  logic shifting;
  logic tdo_r;
  logic tdo_en_r;

  // state transitions
  always_comb begin
    case (state_r)
      TAP_RESET:      state_nxt = i_tms ? TAP_RESET : TAP_IDLE;
      TAP_IDLE:       state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_DR:  state_nxt = i_tms ? TAP_SELECT_IR : TAP_CAPTURE_DR;
      TAP_CAPTURE_DR: state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_SHIFT_DR:   state_nxt = i_tms ? TAP_EXIT1_DR : TAP_SHIFT_DR;
      TAP_EXIT1_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_PAUSE_DR;
      TAP_PAUSE_DR:   state_nxt = i_tms ? TAP_EXIT2_DR : TAP_PAUSE_DR;
      TAP_EXIT2_DR:   state_nxt = i_tms ? TAP_UPDATE_DR : TAP_SHIFT_DR;
      TAP_UPDATE_DR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
      TAP_SELECT_IR:  state_nxt = i_tms ? TAP_RESET : TAP_CAPTURE_IR;
      TAP_CAPTURE_IR: state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_SHIFT_IR:   state_nxt = i_tms ? TAP_EXIT1_IR : TAP_SHIFT_IR;
      TAP_EXIT1_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_PAUSE_IR;
      TAP_PAUSE_IR:   state_nxt = i_tms ? TAP_EXIT2_IR : TAP_PAUSE_IR;
      TAP_EXIT2_IR:   state_nxt = i_tms ? TAP_UPDATE_IR : TAP_SHIFT_IR;
      TAP_UPDATE_IR:  state_nxt = i_tms ? TAP_SELECT_DR : TAP_IDLE;
    endcase
  end

  // TRST acts at once and is released without a synchronizer, so the
  // first TCK edge after it rises already moves the TAP.
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r <= TAP_RESET;
    end else begin
      state_r <= state_nxt;
    end
  end

  // instruction register
  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      ir_shift_r <= JTAG_IR_CAPTURE;
      ir_r       <= JTAG_IR_IDCODE;
    end else begin
      case (state_r)
        TAP_CAPTURE_IR: ir_shift_r <= JTAG_IR_CAPTURE;
        TAP_SHIFT_IR:   ir_shift_r <= {i_tdi, ir_shift_r[JTAG_IR_W-1:1]};
        default:        ;
      endcase
      if (state_nxt == TAP_RESET) begin
        ir_r <= JTAG_IR_IDCODE;
      end else if (state_r == TAP_UPDATE_IR) begin
        ir_r <= ir_shift_r;
      end
    end
  end

  // test data out, changed at the falling edge
  assign shifting = state_r == TAP_SHIFT_IR || state_r == TAP_SHIFT_DR;

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else begin
      tdo_en_r <= shifting;
      if (state_r == TAP_SHIFT_IR) begin
        tdo_r <= ir_shift_r[0];
      end else if (state_r == TAP_SHIFT_DR) begin
        tdo_r <= i_dr_tdo;
      end else begin
        tdo_r <= 1'b0;
      end
    end
  end

  assign o_state       = state_r;
  assign o_instruction = ir_r;
  assign o_tdo         = tdo_r;
  assign o_tdo_en      = tdo_en_r;

`ifndef SYNTHESIS
  // idcode holds through TRST as well, so TRST does not disable it
  idcode_in_reset :
  assert property (@(posedge i_tck) state_r == TAP_RESET |-> ir_r == JTAG_IR_IDCODE);

  tdo_enabled_after_shift_only :
  assert property (@(negedge i_tck) disable iff (!i_trst_n) o_tdo_en |-> $past(shifting));

  tdo_low_while_disabled :
  assert property (@(negedge i_tck) disable iff (!i_trst_n) !o_tdo_en |-> !o_tdo);
`endif

endmodule
