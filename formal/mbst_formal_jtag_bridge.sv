module mbst_formal_jtag_bridge
  import mbst_pkg::*;
#(
    parameter int RATIO = 8,
    parameter int HOLDOFF_CYCLES = 24,
    parameter int SCAN_GAP = 4,
    parameter int START_GAP = 1,
    parameter int ANSWER_BOUND = 8,
    parameter bit CHECK_TRST = 1'b1
) (
    input logic                             i_clk,
    input logic                             i_tck,
    input logic                             i_trst_n,
    input logic                             i_rst_n,
    input logic                             i_dbg_en,
    input logic                             i_tap_reset,
    input logic                             i_update,
    input logic                             i_capture,
    input logic                             i_busy_clear,
    input logic          [DBG_ACCESS_W-1:0] i_access_value,
    input logic                             i_ready_late,
    input dbg_response_t                    i_response
);

  // The request records start at their power-on values and are never reset,
  // because they follow each request across the resets of both halves. TRST
  // is sampled by the checks as well as used as the asynchronous reset of the
  // TAP model.
  // verilator lint_off PROCASSINIT
  // verilator lint_off SYNCASYNCNET

  localparam int ID_W = 8;
  localparam int SCAN_W = $clog2(SCAN_GAP + 1);
  localparam int GAP_W = $clog2(START_GAP + 1);
  localparam int AGE_W = $clog2(ANSWER_BOUND + 2);
  localparam logic [AGE_W-1:0] AGE_MAX = '1;

  // debugger side of the TAP
  // TRST puts the TAP in Test-Logic-Reset at once, and every other TAP output
  // changes at the rising edge of TCK. A capture of DBG_ACCESS comes at least
  // SCAN_GAP edges after Test-Logic-Reset or a busy clear, and an update that
  // may start an access at least START_GAP edges after a capture, with no
  // update, busy clear or Test-Logic-Reset between them. A real TAP needs 13
  // edges for the instruction scan that selects DBG_ACCESS again and 46 for
  // the shifts that put a read or a write into the operation field.
  logic                    tap_reset_r;
  logic                    update_r;
  logic                    capture_r;
  logic                    busy_clear_r;
  logic                    captured_r;
  logic [      SCAN_W-1:0] scan_r;
  logic [       GAP_W-1:0] gap_r;
  logic [DBG_ACCESS_W-1:0] access_value_r;
  logic                    update_now;
  logic                    capture_now;
  logic                    busy_clear_now;

  assign update_now = !i_tap_reset && i_update && captured_r && gap_r == GAP_W'(START_GAP);
  assign capture_now = !i_tap_reset && !update_now && i_capture && scan_r == SCAN_W'(SCAN_GAP);
  assign busy_clear_now = !i_tap_reset && !update_now && !capture_now && i_busy_clear;

  always_ff @(posedge i_tck or negedge i_trst_n) begin
    if (!i_trst_n) begin
      tap_reset_r  <= 1'b1;
      update_r     <= 1'b0;
      capture_r    <= 1'b0;
      busy_clear_r <= 1'b0;
      captured_r   <= 1'b0;
      scan_r       <= '0;
      gap_r        <= '0;
    end else begin
      tap_reset_r  <= i_tap_reset;
      update_r     <= update_now;
      capture_r    <= capture_now;
      busy_clear_r <= busy_clear_now;
      if (i_tap_reset || busy_clear_now) begin
        scan_r <= '0;
      end else if (scan_r != SCAN_W'(SCAN_GAP)) begin
        scan_r <= scan_r + 1'b1;
      end
      if (capture_now) begin
        captured_r <= 1'b1;
        gap_r      <= '0;
      end else begin
        if (i_tap_reset || update_now || busy_clear_now) begin
          captured_r <= 1'b0;
        end
        if (gap_r != GAP_W'(START_GAP)) begin
          gap_r <= gap_r + 1'b1;
        end
      end
    end
  end

  always_ff @(posedge i_tck) begin
    access_value_r <= i_access_value;
  end

  // the two bridge halves
  logic                           sticky_busy;
  logic                           outstanding;
  dbg_status_e                    capture_status;
  logic          [APB_DATA_W-1:0] capture_data;
  logic                           request;
  dbg_request_t                   request_payload;
  logic                           ack;
  dbg_answer_t                    answer;
  logic                           answer_reset;
  dbg_answer_t                    answer_view;
  logic                           dbg_valid;
  dbg_request_t                   dbg_request;
  logic                           dbg_ready_r;
  dbg_response_t                  dbg_response_r;

  mbst_jtag_bridge_tck u_tck (
      .i_tck            (i_tck),
      .i_trst_n         (i_trst_n),
      .i_tap_reset      (tap_reset_r),
      .i_access_capture (capture_r),
      .i_access_update  (update_r),
      .i_access_value   (access_value_r),
      .i_busy_clear     (busy_clear_r),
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

  mbst_jtag_bridge_core #(
      .HOLDOFF_CYCLES(HOLDOFF_CYCLES)
  ) u_core (
      .i_clk            (i_clk),
      .i_rst_n          (i_rst_n),
      .i_dbg_en         (i_dbg_en),
      .i_request        (request),
      .i_request_payload(request_payload),
      .o_ack            (ack),
      .o_answer         (answer),
      .o_answer_reset   (answer_reset),
      .o_dbg_valid      (dbg_valid),
      .o_dbg_request    (dbg_request),
      .i_dbg_ready      (dbg_ready_r),
      .i_dbg_response   (dbg_response_r)
  );

  logic unused_outputs;

  assign unused_outputs = ^{sticky_busy, outstanding, capture_status, capture_data};

  // register block
  // The access path answers a debug access one or two cycles after it is
  // presented, with any data and error flag.
  logic waited_r;
  logic ready_nxt;

  assign ready_nxt = dbg_valid && !dbg_ready_r && (waited_r || !i_ready_late);

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      dbg_ready_r <= 1'b0;
      waited_r    <= 1'b0;
    end else begin
      dbg_ready_r <= ready_nxt;
      waited_r    <= dbg_valid && !dbg_ready_r && !ready_nxt;
    end
    dbg_response_r <= i_response;
  end

  // checks start once each half has seen its reset
  // The tck half counts as reset after a TCK edge in TRST, or at once when
  // CHECK_TRST holds it to the rule that TRST acts at once.
  logic trst_clocked_r = 1'b0;
  logic tck_checking;

  always_ff @(posedge i_tck) begin
    if (!i_trst_n) begin
      trst_clocked_r <= 1'b1;
    end
  end

  assign tck_checking = CHECK_TRST || trst_clocked_r;

  // requests at the tck side
  // Each start of the tck half is a new request with the next number, and its
  // payload is decoded from the update that the tck half sampled. The record
  // is taken at the edge of the start, because TRST may drop the request
  // again before the next edge. A fall of the request outside a tck reset is
  // the answer being taken, where the reset is either applied at the edge or
  // held by TRST at once.
  logic        request_r = 1'b0;
  logic        update_sampled_r = 1'b0;
  logic        control_reset_r = 1'b1;
  dbg_answer_t answer_sampled_r;
  logic        started;
  logic        taken;

  logic        start_now;

  // the answer as the tck half takes it, the reset flag over the status
  assign answer_view.status = answer_reset ? DBG_STATUS_RESET : answer.status;
  assign answer_view.data   = answer.data;

  assign start_now = u_tck.start && u_tck.control_rst_n;

  always_ff @(posedge i_tck) begin
    request_r        <= request;
    update_sampled_r <= update_r;
    control_reset_r  <= !u_tck.control_rst_n;
    answer_sampled_r <= answer_view;
  end

  assign started = request && !request_r;
  assign taken   = !request && request_r && !control_reset_r && u_tck.trst_sync_n;

  // request record, kept across every reset
  // Requests are numbered from 1 and the count skips 0 when it wraps, so
  // number 0 stands for no request.
  logic         [ ID_W-1:0] id_r = '0;
  logic                     live_r = 1'b0;
  dbg_request_t             payload_r;
  logic         [AGE_W-1:0] age_r = '0;
  dbg_request_t             update_payload;

  assign update_payload = '{
          write: access_value_r[DBG_OP_LSB+:2] == DBG_OP_WRITE,
          address: access_value_r[DBG_ADDR_LSB+:APB_ADDR_W],
          data: access_value_r[DBG_DATA_LSB+:APB_DATA_W]
      };

  always_ff @(posedge i_tck) begin
    if (start_now) begin
      id_r      <= id_r == '1 ? ID_W'(1) : id_r + 1'b1;
      payload_r <= update_payload;
      age_r     <= '0;
      live_r    <= 1'b1;
    end else begin
      if (age_r != AGE_MAX) begin
        age_r <= age_r + 1'b1;
      end
      live_r <= live_r && !taken && u_tck.control_rst_n;
    end
  end

  // accesses, acknowledges and resets at the core side
  // A request meets a core reset when the core was in reset at its first core
  // edge or is reset later.
  logic                     valid_r = 1'b0;
  logic                     ack_r = 1'b0;
  logic                     presented;
  logic                     ack_rose;
  logic          [ID_W-1:0] access_id_r = '0;
  logic          [ID_W-1:0] ack_id_r = '0;
  logic          [ID_W-1:0] ack_id;
  dbg_response_t            access_response_r;
  logic                     access_pending_r = 1'b0;
  logic                     core_in_reset_r = 1'b1;
  logic                     core_started_r = 1'b0;
  logic          [ID_W-1:0] core_id_r = '0;
  logic                     reset_near_r = 1'b1;
  logic          [ID_W-1:0] reset_id_r = '0;

  always_ff @(posedge i_clk) begin
    valid_r         <= dbg_valid;
    ack_r           <= ack;
    core_in_reset_r <= !i_rst_n;
    core_started_r  <= core_started_r || !i_rst_n;
    if (id_r != core_id_r) begin
      core_id_r    <= id_r;
      reset_near_r <= core_in_reset_r;
    end
    if (!i_rst_n) begin
      reset_id_r <= id_r;
    end
    if (presented) begin
      access_id_r      <= id_r;
      access_pending_r <= 1'b1;
    end
    if (dbg_valid && dbg_ready_r && i_rst_n) begin
      access_response_r <= dbg_response_r;
      access_pending_r  <= 1'b0;
    end
    ack_id_r <= ack_id;
  end

  assign presented = dbg_valid && !valid_r;
  assign ack_rose  = ack && !ack_r;
  assign ack_id    = ack_rose ? id_r : ack_id_r;

  // data held for the other side
  // The answer must not change while the tck side will take it at its next
  // edge, and the payload must not change while the core sees the request.
  dbg_answer_t  answer_before_r;
  logic         take_armed_r = 1'b0;
  dbg_request_t payload_before_r;
  logic         request_seen_r = 1'b0;

  always_ff @(posedge i_clk) begin
    answer_before_r <= answer;
    take_armed_r    <= tck_checking && core_started_r && u_tck.request_r && u_tck.ack_seen;
  end

  always_ff @(posedge i_tck) begin
    payload_before_r <= request_payload;
    request_seen_r   <= tck_checking && core_started_r && u_core.request_sync;
  end

  // the answer a request may receive
  logic answer_matches;
  logic accessed;
  logic reset_struck;

  assign accessed = access_id_r == id_r && !access_pending_r;
  assign reset_struck = (reset_near_r && core_id_r == id_r) || reset_id_r == id_r;

  always_comb begin
    case (answer_sampled_r.status)
      DBG_STATUS_DONE: begin
        answer_matches = accessed && !access_response_r.error &&
            answer_sampled_r.data == access_response_r.data;
      end
      DBG_STATUS_ERROR: begin
        answer_matches = accessed && access_response_r.error;
      end
      DBG_STATUS_DISABLED: begin
        answer_matches = access_id_r != id_r;
      end
      DBG_STATUS_RESET: begin
        answer_matches = reset_struck;
      end
      default: begin
        answer_matches = 1'b0;
      end
    endcase
  end

  // immediate properties for the proof
  always_comb begin
    // TRST resets the tck half at once, also with TCK stopped. Simulation
    // checks only the clocked form, because there TRST reaches this check
    // before the reset it causes.
`ifdef FORMAL
    if (CHECK_TRST) begin
      request_low_in_trst : assert (!(!i_trst_n && request));
    end
`endif

    if (tck_checking) begin
      // the tck side takes an answer only for a live request, so at most one
      // for each, and only the answer raised for it
      answer_once : assert (!(taken && !live_r));
      answer_own_ack : assert (!(taken && ack_id != id_r));
      answer_value : assert (!(taken && !answer_matches));

      // a request raised without a reset is answered within ANSWER_BOUND edges
      answer_in_bound : assert (!(live_r && !reset_struck && age_r > AGE_W'(ANSWER_BOUND)));

      // the payload is loaded with the request and kept while it is up
      request_payload_loaded : assert (!(started && !update_sampled_r));
      request_payload_kept : assert (!(request && request_payload != payload_r));
    end

    // crossing data held while the other side samples it
    answer_held : assert (!(take_armed_r && answer != answer_before_r));
    payload_held : assert (!(request_seen_r && request_payload != payload_before_r));

    // the core presents one access for each request, with its payload,
    // from its first reset on
    if (core_started_r) begin
      access_after_request : assert (!(presented && id_r == '0));
      access_once : assert (!(presented && access_id_r == id_r && id_r != '0));
      access_payload : assert (!(dbg_valid && dbg_request != payload_r));
    end
  end

`ifdef FORMAL
  logic first;
  logic clk_past;
  logic tck_past;
  logic [3:0] core_edges;

  mbst_formal_jtag_bridge_clocks u_clocks (
      .i_clk       (i_clk),
      .i_tck       (i_tck),
      .o_first     (first),
      .o_clk_past  (clk_past),
      .o_tck_past  (tck_past),
      .o_core_edges(core_edges)
  );

  // environment
  // Both resets are asserted at power-on. The core clock toggles at every
  // solver step, and TCK rises only after RATIO core clock edges, so it runs
  // at most at its 50 MHz against the 400 MHz core clock and may be slower or
  // stopped. TRST and the core reset change at any time. Without CHECK_TRST,
  // TCK rises at least once in the power-on TRST, which then holds the tck
  // half in reset whether or not TRST acts at once.
  always_comb begin
    if (first) begin
      assume (!i_trst_n);
      assume (!i_rst_n);
      assume (!i_clk);
      assume (!i_tck);
    end else begin
      assume (i_clk != clk_past);
    end
    if (i_tck && !tck_past && !first) begin
      assume (core_edges >= 4'(RATIO));
    end
    if (!CHECK_TRST && !trst_clocked_r) begin
      assume (!i_trst_n);
      assume (!i_rst_n);
    end
  end

  // reachability
  always_comb begin
    if (tck_checking && core_started_r) begin
      cover (taken && answer_sampled_r.status == DBG_STATUS_DONE);
      cover (taken && answer_sampled_r.status == DBG_STATUS_ERROR);
      cover (taken && answer_sampled_r.status == DBG_STATUS_DISABLED);
      cover (taken && answer_sampled_r.status == DBG_STATUS_RESET);
      cover (taken && answer_sampled_r.status == DBG_STATUS_RESET && accessed);
      cover (presented && !request);
      cover (start_now && id_r == ID_W'(1));
    end
  end
`else
  // the same properties as concurrent assertions, for simulation
  if (CHECK_TRST) begin : g_trst
    request_low_in_trst_a :
    assert property (@(posedge i_clk) !i_trst_n |-> !request);
  end

  // answers at the tck side
  answer_once_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking) taken |-> live_r);
  answer_own_ack_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking) taken |-> ack_id == id_r);
  answer_value_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking) taken |-> answer_matches);
  answer_in_bound_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking)
    live_r && !reset_struck |-> age_r <= AGE_W'(ANSWER_BOUND));
  request_payload_loaded_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking) started |-> update_sampled_r);
  request_payload_kept_a :
  assert property (@(posedge i_tck) disable iff (!tck_checking) request |-> request_payload == payload_r);

  // crossing data
  answer_held_a :
  assert property (@(posedge i_clk) take_armed_r |-> answer == answer_before_r);
  payload_held_a :
  assert property (@(posedge i_tck) request_seen_r |-> request_payload == payload_before_r);

  // accesses at the core side
  access_after_request_a :
  assert property (@(posedge i_clk) disable iff (!core_started_r) presented |-> id_r != '0);
  access_once_a :
  assert property (@(posedge i_clk) disable iff (!core_started_r)
    presented && id_r != '0 |-> access_id_r != id_r);
  access_payload_a :
  assert property (@(posedge i_clk) disable iff (!core_started_r) dbg_valid |-> dbg_request == payload_r);
`endif

endmodule
