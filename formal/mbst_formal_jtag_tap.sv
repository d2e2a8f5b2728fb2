module mbst_formal_jtag_tap
  import mbst_pkg::*;
#(
    parameter logic [31:0] IDCODE = 32'h14D4_2001
) (
    input logic               i_tck,
    input logic               i_trst_n,
    input logic               i_tms,
    input logic               i_tdi,
    input logic               i_sticky_busy,
    input logic               i_outstanding,
    input dbg_status_e        i_capture_status,
    input logic        [31:0] i_capture_data,
    input logic               i_ack,
    input dbg_answer_t        i_answer,
    input logic               i_answer_reset
);

  // TRST is both the asynchronous reset of the reference and a sampled
  // input of the checks.
  // verilator lint_off SYNCASYNCNET

  localparam logic [4:0] CODE_IDCODE = 5'b00001;
  localparam logic [4:0] CODE_DBG_CTRL = 5'b01000;
  localparam logic [4:0] CODE_DBG_ACCESS = 5'b01001;
  localparam logic [4:0] CODE_BYPASS = 5'b11111;
  localparam logic [4:0] IR_CAPTURE = 5'b00001;
  localparam int ACCESS_BITS = 46;
  localparam logic [7:0] ACCESS_LENGTH = 8'd46;
  localparam logic [3:0] PORT_VERSION = 4'd1;
  localparam logic [2:0] STATUS_DONE = 3'd1;
  localparam logic [2:0] STATUS_BUSY = 3'd3;

  // units under test
  tap_state_e                    state;
  logic       [   JTAG_IR_W-1:0] instruction;
  logic                          tdo;
  logic                          tdo_en;
  logic                          dr_tdo;
  logic                          access_capture;
  logic                          access_update;
  logic       [DBG_ACCESS_W-1:0] access_value;
  logic                          busy_clear;

  mbst_jtag_tap u_tap (
      .i_tck        (i_tck),
      .i_trst_n     (i_trst_n),
      .i_tms        (i_tms),
      .i_tdi        (i_tdi),
      .i_dr_tdo     (dr_tdo),
      .o_state      (state),
      .o_instruction(instruction),
      .o_tdo        (tdo),
      .o_tdo_en     (tdo_en)
  );

  mbst_jtag_dr #(
      .JTAG_IDCODE(IDCODE)
  ) u_dr (
      .i_tck           (i_tck),
      .i_tdi           (i_tdi),
      .i_state         (state),
      .i_instruction   (instruction),
      .o_dr_tdo        (dr_tdo),
      .i_sticky_busy   (i_sticky_busy),
      .i_outstanding   (i_outstanding),
      .i_capture_status(i_capture_status),
      .i_capture_data  (i_capture_data),
      .o_access_capture(access_capture),
      .o_access_update (access_update),
      .o_access_value  (access_value),
      .o_busy_clear    (busy_clear)
  );

  // The data registers take the bridge status as free inputs, held to the
  // rule that the tck half of the bridge keeps: busy with zero data while
  // sticky busy is set, and zero data unless the status is done. The rule is
  // checked on a bridge driven by the data registers, with a free core side.
  logic                bridge_sticky_busy;
  logic                bridge_outstanding;
  dbg_status_e         bridge_status;
  logic         [31:0] bridge_data;
  logic                bridge_request;
  dbg_request_t        bridge_payload;
  logic                status_rule;
  logic                bridge_rule;

  mbst_jtag_bridge_tck u_bridge (
      .i_tck            (i_tck),
      .i_trst_n         (i_trst_n),
      .i_tap_reset      (state == TAP_RESET),
      .i_access_capture (access_capture),
      .i_access_update  (access_update),
      .i_access_value   (access_value),
      .i_busy_clear     (busy_clear),
      .o_sticky_busy    (bridge_sticky_busy),
      .o_outstanding    (bridge_outstanding),
      .o_capture_status (bridge_status),
      .o_capture_data   (bridge_data),
      .o_request        (bridge_request),
      .o_request_payload(bridge_payload),
      .i_ack            (i_ack),
      .i_answer         (i_answer),
      .i_answer_reset   (i_answer_reset)
  );

  assign status_rule = (!i_sticky_busy || i_capture_status == DBG_STATUS_BUSY) &&
      (i_capture_status == DBG_STATUS_DONE || i_capture_data == '0);
  assign bridge_rule = (!bridge_sticky_busy || bridge_status == DBG_STATUS_BUSY) &&
      (bridge_status == DBG_STATUS_DONE || bridge_data == '0);

  logic unused_bridge;

  assign unused_bridge = ^{bridge_outstanding, bridge_request, bridge_payload};

  // reference controller, IEEE 1149.1 state table
  tap_state_e state_r;
  tap_state_e state_nxt;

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
      default:        state_nxt = TAP_RESET;
    endcase
  end

  // The instruction turns to IDCODE at the edge that enters
  // Test-Logic-Reset, so it reads IDCODE throughout that state.
  logic [4:0] ir_shift_r;
  logic [4:0] instruction_r;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      state_r       <= TAP_RESET;
      instruction_r <= CODE_IDCODE;
    end else begin
      state_r <= state_nxt;
      if (state_nxt == TAP_RESET) begin
        instruction_r <= CODE_IDCODE;
      end else if (state_r == TAP_UPDATE_IR) begin
        instruction_r <= ir_shift_r;
      end
    end
  end

  always_ff @(posedge i_tck) begin
    if (state_r == TAP_CAPTURE_IR) begin
      ir_shift_r <= IR_CAPTURE;
    end else if (state_r == TAP_SHIFT_IR) begin
      ir_shift_r <= {i_tdi, ir_shift_r[4:1]};
    end
  end

  // reference data registers
  // One register stands for all four. TDI enters at the top bit of the
  // selected length, and the bits above it stay 0.
  logic [ACCESS_BITS-1:0] dr_r;
  logic [ACCESS_BITS-1:0] dr_capture;
  logic [ACCESS_BITS-1:0] dr_shifted;
  logic [            2:0] status_seen;
  logic [           31:0] data_seen;

  assign status_seen = i_sticky_busy ? STATUS_BUSY : i_capture_status;
  assign data_seen   = status_seen == STATUS_DONE ? i_capture_data : 32'd0;

  always_comb begin
    case (instruction_r)
      CODE_IDCODE: begin
        dr_capture = {14'd0, IDCODE};
        dr_shifted = {14'd0, i_tdi, dr_r[31:1]};
      end
      CODE_DBG_CTRL: begin
        dr_capture = {
          14'd0, 1'b0, 13'd0, i_outstanding, i_sticky_busy, 4'd0, ACCESS_LENGTH, PORT_VERSION
        };
        dr_shifted = {14'd0, i_tdi, dr_r[31:1]};
      end
      CODE_DBG_ACCESS: begin
        dr_capture = {data_seen, 9'd0, status_seen, 2'd0};
        dr_shifted = {i_tdi, dr_r[ACCESS_BITS-1:1]};
      end
      default: begin
        dr_capture = '0;
        dr_shifted = {{(ACCESS_BITS - 1) {1'b0}}, i_tdi};
      end
    endcase
  end

  always_ff @(posedge i_tck) begin
    if (state_r == TAP_CAPTURE_DR) begin
      dr_r <= dr_capture;
    end else if (state_r == TAP_SHIFT_DR) begin
      dr_r <= dr_shifted;
    end
  end

  // reference TDO
  logic tdo_r;
  logic tdo_en_r;

  always_ff @(negedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end else if (state_r == TAP_SHIFT_IR) begin
      tdo_r    <= ir_shift_r[0];
      tdo_en_r <= 1'b1;
    end else if (state_r == TAP_SHIFT_DR) begin
      tdo_r    <= dr_r[0];
      tdo_en_r <= 1'b1;
    end else begin
      tdo_r    <= 1'b0;
      tdo_en_r <= 1'b0;
    end
  end

  // reference commands to the bridge
  logic capture_ref;
  logic update_ref;
  logic busy_clear_ref;

  assign capture_ref = state_r == TAP_CAPTURE_DR && instruction_r == CODE_DBG_ACCESS;
  assign update_ref = state_r == TAP_UPDATE_DR && instruction_r == CODE_DBG_ACCESS;
  assign busy_clear_ref = state_r == TAP_UPDATE_DR && instruction_r == CODE_DBG_CTRL && dr_r[31];

  // TMS-high edges in a row and the state they started from, and shift
  // edges since the last capture
  logic       [2:0] tms_high_r;
  tap_state_e       run_start_r;
  logic       [5:0] shifts_r;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tms_high_r  <= '0;
      run_start_r <= TAP_RESET;
    end else if (!i_tms) begin
      tms_high_r <= '0;
    end else if (tms_high_r != 3'd5) begin
      tms_high_r <= tms_high_r + 1'b1;
      if (tms_high_r == '0) begin
        run_start_r <= state_r;
      end
    end
  end

  always_ff @(posedge i_tck) begin
    if (state_r == TAP_CAPTURE_DR) begin
      shifts_r <= '0;
    end else if (state_r == TAP_SHIFT_DR && shifts_r != '1) begin
      shifts_r <= shifts_r + 1'b1;
    end
  end

  // immediate properties for the proof
  always_comb begin
    idcode_default : assert (JTAG_IDCODE_DEFAULT == 32'h14D4_2001);

    state_match : assert (state == state_r);
    instruction_match : assert (instruction == instruction_r);
    tdo_match : assert (tdo == tdo_r);
    tdo_en_match : assert (tdo_en == tdo_en_r);
    capture_match : assert (access_capture == capture_ref);
    update_match : assert (access_update == update_ref);
    value_match : assert (!(update_ref && access_value != dr_r));
    busy_clear_match : assert (busy_clear == busy_clear_ref);

    // checks at the ports that need no reference
    // TRST acts at once, also with TCK stopped. Simulation checks only the
    // clocked form, because there TRST reaches this check before the reset
    // it causes.
`ifdef FORMAL
    reset_in_trst : assert (!(!i_trst_n && state != TAP_RESET));
    tdo_off_in_trst : assert (!(!i_trst_n && (tdo || tdo_en)));
`endif
    reset_after_five : assert (!(tms_high_r == 3'd5 && state != TAP_RESET));

    bridge_status_rule : assert (bridge_rule);
  end

`ifdef FORMAL
  logic first;
  logic tck_past;

  mbst_formal_jtag_tap_clock u_clock (
      .i_tck     (i_tck),
      .o_first   (first),
      .o_tck_past(tck_past)
  );

  // environment
  // TRST is asserted at power-on, and TCK toggles at every solver step, so
  // two steps are one TCK period. TRST, TMS, TDI and the bridge status
  // change at any step.
  always_comb begin
    if (first) begin
      assume (!i_trst_n);
      assume (!i_tck);
    end else begin
      assume (i_tck != tck_past);
    end
    assume (status_rule);
  end

  // reachability
  always_comb begin
    cover (state == TAP_RESET && i_trst_n);
    cover (state == TAP_IDLE);
    cover (state == TAP_SELECT_DR);
    cover (state == TAP_CAPTURE_DR);
    cover (state == TAP_SHIFT_DR);
    cover (state == TAP_EXIT1_DR);
    cover (state == TAP_PAUSE_DR);
    cover (state == TAP_EXIT2_DR);
    cover (state == TAP_UPDATE_DR);
    cover (state == TAP_SELECT_IR);
    cover (state == TAP_CAPTURE_IR);
    cover (state == TAP_SHIFT_IR);
    cover (state == TAP_EXIT1_IR);
    cover (state == TAP_PAUSE_IR);
    cover (state == TAP_EXIT2_IR);
    cover (state == TAP_UPDATE_IR);

    cover (state == TAP_SHIFT_DR && instruction == CODE_IDCODE && shifts_r == 6'd2);
    cover (state == TAP_SHIFT_DR && instruction == CODE_DBG_CTRL);
    cover (state == TAP_SHIFT_DR && instruction == CODE_DBG_ACCESS);
    cover (state == TAP_SHIFT_DR && instruction == CODE_BYPASS);
    cover (state == TAP_SHIFT_DR && instruction == 5'b00000);
    cover (tms_high_r == 3'd5 && run_start_r == TAP_SHIFT_DR);
    cover (tms_high_r == 3'd5 && run_start_r == TAP_PAUSE_IR);
    cover (busy_clear);
    cover (access_capture);
    cover (access_update && shifts_r == 6'd2);
  end
`else
  // the same properties as concurrent assertions, for simulation
  idcode_default_a :
  assert property (@(posedge i_tck) JTAG_IDCODE_DEFAULT == 32'h14D4_2001);

  state_match_a :
  assert property (@(posedge i_tck) state == state_r);
  instruction_match_a :
  assert property (@(posedge i_tck) instruction == instruction_r);
  tdo_match_a :
  assert property (@(posedge i_tck) tdo == tdo_r);
  tdo_en_match_a :
  assert property (@(posedge i_tck) tdo_en == tdo_en_r);
  capture_match_a :
  assert property (@(posedge i_tck) access_capture == capture_ref);
  update_match_a :
  assert property (@(posedge i_tck) access_update == update_ref);
  value_match_a :
  assert property (@(posedge i_tck) update_ref |-> access_value == dr_r);
  busy_clear_match_a :
  assert property (@(posedge i_tck) busy_clear == busy_clear_ref);

  reset_in_trst_a :
  assert property (@(posedge i_tck) !i_trst_n |-> state == TAP_RESET);
  reset_after_five_a :
  assert property (@(posedge i_tck) tms_high_r == 3'd5 |-> state == TAP_RESET);
  tdo_off_in_trst_a :
  assert property (@(posedge i_tck) !i_trst_n |-> !tdo && !tdo_en);

  bridge_status_rule_a :
  assert property (@(posedge i_tck) bridge_rule);

  // the proof assumes this of the free status, the testbench must keep it
  status_rule_a :
  assert property (@(posedge i_tck) status_rule);
`endif

endmodule
