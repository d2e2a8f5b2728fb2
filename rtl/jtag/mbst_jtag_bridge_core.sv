module mbst_jtag_bridge_core
  import mbst_pkg::*;
#(
    parameter int SYNC_STAGES = 2,
    parameter int HOLDOFF_CYCLES = 24
) (
    input  logic          i_clk,
    input  logic          i_rst_n,
    input  logic          i_dbg_en,
    // tck side
    input  logic          i_request,
    input  dbg_request_t  i_request_payload,
    output logic          o_ack,
    output dbg_answer_t   o_answer,
    output logic          o_answer_reset,
    // register block
    output logic          o_dbg_valid,
    output dbg_request_t  o_dbg_request,
    input  logic          i_dbg_ready,
    input  dbg_response_t i_dbg_response
);

  typedef enum logic [2:0] {
    CORE_SETTLE,
    CORE_HOLD,
    CORE_IDLE,
    CORE_ACCESS,
    CORE_ACK
  } core_state_e;

  localparam int HOLDOFF_W = $clog2(HOLDOFF_CYCLES + 1);
  localparam logic [HOLDOFF_W-1:0] SETTLE_END = HOLDOFF_W'(SYNC_STAGES);
  localparam logic [HOLDOFF_W-1:0] HOLDOFF_END = HOLDOFF_W'(HOLDOFF_CYCLES);

  core_state_e state_r;
  logic [HOLDOFF_W-1:0] count_r;
  logic request_sync;
  logic dbg_en_sync;
  logic valid_r;
  logic ack_r;
  logic answer_load;
  logic reset_load;
  logic answer_reset_r;
  dbg_answer_t answer_nxt;
  dbg_answer_t answer_r;
  dbg_request_t request_r;

  // request and enable into the core
  mbst_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_request_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_request),
      .o_q    (request_sync)
  );

  mbst_sync #(
      .WIDTH(1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE(1'b0)
  ) u_dbg_en_sync (
      .i_clk  (i_clk),
      .i_rst_n(i_rst_n),
      .i_d    (i_dbg_en),
      .o_q    (dbg_en_sync)
  );

  // The synchronizer shows 0 for its depth after reset, so a request already
  // up is recognized only once it has filled. Such a request gets the reset
  // answer HOLDOFF_CYCLES after the reset, three TCK periods at the fastest
  // TCK, which lets the tck side take an answer whose acknowledge the reset
  // cut. A request that falls meanwhile is owed nothing.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r <= CORE_SETTLE;
      count_r <= '0;
      valid_r <= 1'b0;
      ack_r   <= 1'b0;
    end else begin
      if (count_r != HOLDOFF_END) begin
        count_r <= count_r + 1'b1;
      end

      case (state_r)
        CORE_SETTLE: begin
          if (count_r == SETTLE_END) begin
            state_r <= request_sync ? CORE_HOLD : CORE_IDLE;
          end
        end
        CORE_HOLD: begin
          if (!request_sync) begin
            state_r <= CORE_IDLE;
          end else if (reset_load) begin
            ack_r   <= 1'b1;
            state_r <= CORE_ACK;
          end
        end
        CORE_IDLE: begin
          if (request_sync && dbg_en_sync) begin
            valid_r <= 1'b1;
            state_r <= CORE_ACCESS;
          end else if (request_sync) begin
            ack_r   <= 1'b1;
            state_r <= CORE_ACK;
          end
        end
        CORE_ACCESS: begin
          if (i_dbg_ready) begin
            valid_r <= 1'b0;
            ack_r   <= 1'b1;
            state_r <= CORE_ACK;
          end
        end
        default: begin
          if (!request_sync) begin
            ack_r   <= 1'b0;
            state_r <= CORE_IDLE;
          end
        end
      endcase
    end
  end

  // answer, loaded with the rising acknowledge
  always_comb begin
    answer_load = 1'b0;
    answer_nxt  = '0;
    case (state_r)
      CORE_IDLE: begin
        answer_load = request_sync && !dbg_en_sync;
        answer_nxt  = '{status: DBG_STATUS_DISABLED, data: '0};
      end
      CORE_ACCESS: begin
        answer_load = i_dbg_ready;
        answer_nxt.status = i_dbg_response.error ? DBG_STATUS_ERROR : DBG_STATUS_DONE;
        answer_nxt.data = i_dbg_response.data;
      end
      default: ;
    endcase
  end

  // The reset answer changes one flop of the answer and keeps the rest. A
  // core reset can cut an acknowledge that the tck side has already sampled,
  // and at a slow TCK the tck side takes the answer at any time after that,
  // so it takes either the first answer whole or the reset status.
  assign reset_load = state_r == CORE_HOLD && request_sync && count_r == HOLDOFF_END;

  // payloads
  always_ff @(posedge i_clk) begin
    if (state_r == CORE_IDLE && request_sync) begin
      request_r <= i_request_payload;
    end
    if (answer_load) begin
      answer_r <= answer_nxt;
    end
    if (answer_load || reset_load) begin
      answer_reset_r <= reset_load;
    end
  end

  assign o_ack          = ack_r;
  assign o_answer       = answer_r;
  assign o_answer_reset = answer_reset_r;
  assign o_dbg_valid    = valid_r;
  assign o_dbg_request  = request_r;

  // parameter checks
  if (HOLDOFF_CYCLES <= SYNC_STAGES) begin : g_holdoff_check
    $error("mbst_jtag_bridge_core: HOLDOFF_CYCLES must exceed SYNC_STAGES");
  end

`ifndef SYNTHESIS
  answer_stable_while_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && $past(
      ack_r
  ) |-> $stable(
      answer_r
  ));

  // an access already presented is answered even when its request has fallen since
  ack_rises_with_request :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      ack_r
  ) |-> $past(
      request_sync || o_dbg_valid
  ));

  ack_held_until_request_low :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) ack_r && request_sync |=> ack_r);

  valid_held_until_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_valid && !i_dbg_ready |=> o_dbg_valid && $stable(
      o_dbg_request
  ));

  valid_low_after_ready :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) o_dbg_valid && i_dbg_ready |=> !o_dbg_valid);

  valid_only_when_enabled :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $rose(
      o_dbg_valid
  ) |-> $past(
      dbg_en_sync
  ));

  no_access_while_ack :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) !(o_dbg_valid && ack_r));
`endif

endmodule
