module mbst_osc_handshake
  import mbst_pkg::*;
#(
    parameter int SYNC_STAGES = 2,
    parameter int HOLDOFF_CYCLES = 32
) (
    // core side
    input  logic                i_clk,
    input  logic                i_rst_n,
    input  logic                i_cmd_valid,
    output logic                o_cmd_ready,
    input  logic                i_cmd_source,
    input  logic [WINDOW_W-1:0] i_cmd_length,
    input  logic                i_discard,
    output logic                o_rsp_valid,
    output logic [ COUNT_W-1:0] o_rsp_count,
    output logic                o_rsp_ok,

    // ref side
    input  logic                i_ref_clk,
    input  logic                i_ref_rst_n,
    output logic                o_ref_start,
    output logic                o_ref_cancel,
    output logic                o_ref_source,
    output logic [WINDOW_W-1:0] o_ref_length,
    input  logic                i_ref_done,
    input  logic [ COUNT_W-1:0] i_ref_count,
    input  logic                i_ref_ok
);

  typedef enum logic [1:0] {
    CORE_HOLD,
    CORE_IDLE,
    CORE_REQUEST,
    CORE_RETURN
  } core_state_e;

  typedef enum logic [1:0] {
    REF_SETTLE,
    REF_IDLE,
    REF_BUSY,
    REF_ACK
  } ref_state_e;

  localparam int HOLDOFF_W = $clog2(HOLDOFF_CYCLES + 1);
  localparam int SETTLE_W = $clog2(SYNC_STAGES + 1);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_END = HOLDOFF_W'(HOLDOFF_CYCLES);
  localparam logic [SETTLE_W-1:0] SETTLE_END = SETTLE_W'(SYNC_STAGES);

  // core side state
  core_state_e core_state_r;
  logic [HOLDOFF_W-1:0] holdoff_r;
  logic request_r;
  logic discard_r;
  logic cmd_source_r;
  logic [WINDOW_W-1:0] cmd_length_r;
  logic ack_sync;
  logic rsp_valid_r;
  logic [COUNT_W-1:0] rsp_count_r;
  logic rsp_ok_r;

  // ref side state
  ref_state_e ref_state_r;
  logic [SETTLE_W-1:0] settle_r;
  logic request_sync;
  logic ack_r;
  logic ref_start_r;
  logic ref_source_r;
  logic [WINDOW_W-1:0] ref_length_r;
  logic [COUNT_W-1:0] ref_count_r;
  logic ref_ok_r;

  // request into ref, acknowledge into core
  mbst_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .i_clk(i_ref_clk),
      .i_rst_n(i_ref_rst_n),
      .i_d(request_r),
      .o_q(request_sync)
  );

  mbst_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .i_clk(i_clk),
      .i_rst_n(i_rst_n),
      .i_d(ack_r),
      .o_q(ack_sync)
  );

  // After a core reset the request stays low for HOLDOFF_CYCLES, long enough
  // for the ref side to see it drop and give up a window it was timing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      core_state_r <= CORE_HOLD;
      holdoff_r    <= '0;
      request_r    <= 1'b0;
      discard_r    <= 1'b0;
      rsp_valid_r  <= 1'b0;
    end else begin
      rsp_valid_r <= 1'b0;
      case (core_state_r)
        CORE_HOLD: begin
          if (holdoff_r != HOLDOFF_END) begin
            holdoff_r <= holdoff_r + 1'b1;
          end else if (!ack_sync) begin
            core_state_r <= CORE_IDLE;
          end
        end
        CORE_IDLE: begin
          if (i_cmd_valid) begin
            request_r    <= 1'b1;
            discard_r    <= 1'b0;
            core_state_r <= CORE_REQUEST;
          end
        end
        CORE_REQUEST: begin
          if (ack_sync) begin
            request_r    <= 1'b0;
            rsp_valid_r  <= !(discard_r || i_discard);
            core_state_r <= CORE_RETURN;
          end else if (i_discard) begin
            discard_r <= 1'b1;
          end
        end
        default: begin
          if (!ack_sync) begin
            core_state_r <= CORE_IDLE;
          end
        end
      endcase
    end
  end

  // command held while the request is up, result taken with the acknowledge
  always_ff @(posedge i_clk) begin
    if (core_state_r == CORE_IDLE && i_cmd_valid) begin
      cmd_source_r <= i_cmd_source;
      cmd_length_r <= i_cmd_length;
    end
    if (core_state_r == CORE_REQUEST && ack_sync) begin
      rsp_count_r <= ref_count_r;
      rsp_ok_r    <= ref_ok_r;
    end
  end

  assign o_cmd_ready = core_state_r == CORE_IDLE;
  assign o_rsp_valid = rsp_valid_r;
  assign o_rsp_count = rsp_count_r;
  assign o_rsp_ok    = rsp_ok_r;

  // A request already up at the first real sample after a ref reset was cut
  // by that reset, so it is answered as an invalid window without timing one.
  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      ref_state_r <= REF_SETTLE;
      settle_r    <= '0;
      ack_r       <= 1'b0;
      ref_start_r <= 1'b0;
    end else begin
      ref_start_r <= 1'b0;
      case (ref_state_r)
        REF_SETTLE: begin
          if (settle_r != SETTLE_END) begin
            settle_r <= settle_r + 1'b1;
          end else if (request_sync) begin
            ack_r       <= 1'b1;
            ref_state_r <= REF_ACK;
          end else begin
            ref_state_r <= REF_IDLE;
          end
        end
        REF_IDLE: begin
          if (request_sync) begin
            ref_start_r <= 1'b1;
            ref_state_r <= REF_BUSY;
          end
        end
        REF_BUSY: begin
          if (!request_sync) begin
            ref_state_r <= REF_IDLE;
          end else if (i_ref_done) begin
            ack_r       <= 1'b1;
            ref_state_r <= REF_ACK;
          end
        end
        default: begin
          if (!request_sync) begin
            ack_r       <= 1'b0;
            ref_state_r <= REF_IDLE;
          end
        end
      endcase
    end
  end

  always_ff @(posedge i_ref_clk) begin
    if (ref_state_r == REF_IDLE && request_sync) begin
      ref_source_r <= cmd_source_r;
      ref_length_r <= cmd_length_r;
    end
    if (ref_state_r == REF_SETTLE && settle_r == SETTLE_END && request_sync) begin
      ref_count_r <= '0;
      ref_ok_r    <= 1'b0;
    end else if (ref_state_r == REF_BUSY && request_sync && i_ref_done) begin
      ref_count_r <= i_ref_count;
      ref_ok_r    <= i_ref_ok;
    end
  end

  assign o_ref_start  = ref_start_r;
  assign o_ref_cancel = ref_state_r == REF_BUSY && !request_sync;
  assign o_ref_source = ref_source_r;
  assign o_ref_length = ref_length_r;

`ifndef SYNTHESIS
  // core side four-phase rules
  request_held_until_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r && !ack_sync |=> request_r);

  command_stable_while_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) request_r && $past(
      request_r
  ) |-> $stable(
      cmd_source_r
  ) && $stable(
      cmd_length_r
  ));

  request_rises_after_ack_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(request_r) |-> !ack_sync);

  // ref side four-phase rules
  ack_held_until_request_low :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) ack_r && request_sync |=> ack_r);

  result_stable_while_ack :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) ack_r && $past(
      ack_r
  ) |-> $stable(
      ref_count_r
  ) && $stable(
      ref_ok_r
  ));

  ack_rises_with_request :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n) $rose(ack_r) |-> request_sync);
`endif

endmodule
