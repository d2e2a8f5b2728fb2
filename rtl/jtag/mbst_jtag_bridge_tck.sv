module mbst_jtag_bridge_tck
  import mbst_pkg::*;
#(
    parameter int SYNC_STAGES = 2
) (
    input  logic                            i_tck,
    input  logic                            i_trst_n,
    input  logic                            i_tap_reset,
    // data register side
    input  logic                            i_access_capture,
    input  logic                            i_access_update,
    input  logic         [DBG_ACCESS_W-1:0] i_access_value,
    input  logic                            i_busy_clear,
    output logic                            o_sticky_busy,
    output logic                            o_outstanding,
    output dbg_status_e                     o_capture_status,
    output logic         [  APB_DATA_W-1:0] o_capture_data,
    // core side
    output logic                            o_request,
    output dbg_request_t                    o_request_payload,
    input  logic                            i_ack,
    input  dbg_answer_t                     i_answer,
    input  logic                            i_answer_reset
);

  logic trst_sync_n;
  logic control_rst_n;
  logic ack_seen;
  dbg_op_e op;
  logic access;
  logic waiting;
  logic start;
  logic take;
  logic request_r;
  logic outstanding_r;
  logic sticky_busy_r;
  dbg_status_e status_r;
  logic [APB_DATA_W-1:0] data_r;
  dbg_request_t payload_r;

  // control reset
  mbst_reset_sync #(
      .STAGES(SYNC_STAGES)
  ) u_trst_sync (
      .i_clk  (i_tck),
      .i_rst_n(i_trst_n),
      .o_rst_n(trst_sync_n)
  );

  assign control_rst_n = trst_sync_n && !i_tap_reset;

  // Not reset, because a reset would show the acknowledge low while it may
  // still be high. The control reset outlasts its depth after TRST.
  mbst_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_ack_sync (
      .i_clk  (i_tck),
      .i_rst_n(1'b1),
      .i_d    (i_ack),
      .o_q    (ack_seen)
  );

  // access start and result
  assign op    = dbg_op_e'(i_access_value[DBG_OP_LSB+:$bits(dbg_op_e)]);
  assign access = i_access_update && (op == DBG_OP_READ || op == DBG_OP_WRITE);
  assign waiting = outstanding_r || ack_seen;
  assign start = access && !waiting && !sticky_busy_r;
  assign take  = request_r && ack_seen;

  // The request doubles as the pending flag, since both rise at the start
  // and fall when the answer is taken. An acknowledge seen high without a
  // request, a late answer to a request dropped by a tck reset, also keeps
  // the access outstanding, so it can never answer the next request.
  // TRST clears the control at once, so it is known with TCK stopped.
  always_ff @(posedge i_tck or negedge trst_sync_n) begin
    if (!trst_sync_n) begin
      request_r     <= 1'b0;
      outstanding_r <= 1'b1;
      sticky_busy_r <= 1'b0;
      status_r      <= DBG_STATUS_NONE;
    end else if (i_tap_reset) begin
      request_r     <= 1'b0;
      outstanding_r <= 1'b1;
      sticky_busy_r <= 1'b0;
      status_r      <= DBG_STATUS_NONE;
    end else begin
      if (start) begin
        request_r <= 1'b1;
      end else if (take) begin
        request_r <= 1'b0;
      end
      outstanding_r <= start || request_r || ack_seen;

      if (i_busy_clear) begin
        sticky_busy_r <= 1'b0;
      end else if (i_access_capture && request_r) begin
        sticky_busy_r <= 1'b1;
      end else if (access && waiting) begin
        sticky_busy_r <= 1'b1;
      end

      if (take) begin
        status_r <= i_answer_reset ? DBG_STATUS_RESET : i_answer.status;
      end
    end
  end

  // payloads
  always_ff @(posedge i_tck) begin
    if (start) begin
      payload_r.write   <= op == DBG_OP_WRITE;
      payload_r.address <= i_access_value[DBG_ADDR_LSB+:APB_ADDR_W];
      payload_r.data    <= i_access_value[DBG_DATA_LSB+:APB_DATA_W];
    end
    if (take) begin
      data_r <= i_answer.data;
    end
  end

  // capture values
  always_comb begin
    if (request_r || sticky_busy_r) begin
      o_capture_status = DBG_STATUS_BUSY;
      o_capture_data   = '0;
    end else begin
      o_capture_status = status_r;
      o_capture_data   = status_r == DBG_STATUS_DONE ? data_r : '0;
    end
  end

  assign o_sticky_busy     = sticky_busy_r;
  assign o_outstanding     = outstanding_r;
  assign o_request         = request_r;
  assign o_request_payload = payload_r;

`ifndef SYNTHESIS
  payload_stable_while_request :
  assert property (@(posedge i_tck) disable iff (!control_rst_n) request_r && $past(
      request_r
  ) |-> $stable(
      payload_r
  ));

  request_rises_after_ack_low :
  assert property (@(posedge i_tck) disable iff (!control_rst_n) $rose(
      request_r
  ) |-> $past(
      !ack_seen && !outstanding_r
  ));

  outstanding_while_request :
  assert property (@(posedge i_tck) disable iff (!control_rst_n) request_r |-> outstanding_r);
`endif

endmodule
