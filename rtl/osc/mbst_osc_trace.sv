module mbst_osc_trace
  import mbst_pkg::*;
(
    input logic i_clk,
    input logic i_rst_n,

    // run control
    input  logic          i_start,
    input  trace_fields_t i_fields,
    input  logic          i_abort,
    input  logic          i_lock_timeout,
    input  logic          i_lock_lost,
    input  trim_codes_t   i_codes,
    output logic          o_busy,
    output logic          o_pll_need,
    output logic          o_lock_stop,

    // windows
    output logic                o_meas_valid,
    output logic                o_meas_source,
    output logic [WINDOW_W-1:0] o_meas_length,
    input  logic                i_meas_ready,
    input  logic                i_result_valid,
    input  logic [ COUNT_W-1:0] i_result_count,
    input  logic                i_result_ok,

    // completion
    output logic       o_finish,
    output slot_done_t o_done
);

  typedef enum logic [2:0] {
    TRACE_IDLE,
    TRACE_ISSUE,
    TRACE_WAIT,
    TRACE_ORDER,
    TRACE_CLIP,
    TRACE_MEDIAN,
    TRACE_CHECK,
    TRACE_NEXT
  } trace_state_e;

  localparam logic [7:0] SAMPLES_MIN = 8'd3;

  trace_state_e state_r;

  // run parameters
  logic [7:0] samples_r;
  logic [WINDOW_W-1:0] length_r;
  logic [COUNT_W-1:0] osc_low_r;
  logic [COUNT_W-1:0] osc_high_r;
  logic [COUNT_W-1:0] pll_low_r;
  logic [COUNT_W-1:0] pll_high_r;
  logic [COUNT_W-1:0] low_limit;
  logic [COUNT_W-1:0] high_limit;

  // progress
  logic source_r;
  logic pll_need_r;
  logic pll_held_r;
  logic [7:0] sample_r;
  logic [7:0] windows_r;
  logic [7:0] windows_nxt;

  // median of the last three windows
  logic [COUNT_W-1:0] newest_r;
  logic [COUNT_W-1:0] middle_r;
  logic [COUNT_W-1:0] oldest_r;
  logic [COUNT_W-1:0] pair_low_r;
  logic [COUNT_W-1:0] pair_high_r;
  logic [COUNT_W-1:0] clipped_r;
  logic [COUNT_W-1:0] filtered_r;

  // lock events
  logic lock_event;
  logic lock_cause_lost;
  logic filter_busy;
  logic lock_pending_r;
  logic lock_lost_r;
  logic lock_end;
  logic lock_end_lost;

  // completion
  logic finish_r;
  slot_done_t done_r;

  logic unused_fields;

  assign unused_fields = ^{i_fields.reserved, i_fields.reserved_window};

  function automatic osc_detail_t make_detail(
      input trim_codes_t codes, input logic [COUNT_W-1:0] count, input logic [7:0] windows);
    osc_detail_t value;
    value = '0;
    value.windows = windows;
    value.count = count;
    value.temp = codes.temp;
    value.fine = codes.fine;
    value.coarse = codes.coarse;
    return value;
  endfunction

  assign windows_nxt = windows_r == '1 ? windows_r : windows_r + 1'b1;
  assign low_limit = source_r ? pll_low_r : osc_low_r;
  assign high_limit = source_r ? pll_high_r : osc_high_r;

  // The clock unit reports a lock event in the cycle after it, and holds only
  // the requesters of that cycle, so a need raised in between does not count.
  assign lock_event = pll_need_r && pll_held_r && (i_lock_lost || i_lock_timeout);
  assign lock_cause_lost = lock_event ? i_lock_lost : lock_lost_r;

  // A loss in the filter steps waits for the filtered count of the window
  // that just returned, so the record covers every window with a result.
  assign filter_busy = state_r == TRACE_ORDER || state_r == TRACE_CLIP || state_r == TRACE_MEDIAN;
  assign lock_end = (lock_event || lock_pending_r) && !filter_busy;
  assign lock_end_lost = lock_end && lock_cause_lost;

  // oscillator windows first, then the pll windows
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r        <= TRACE_IDLE;
      source_r       <= 1'b0;
      pll_need_r     <= 1'b0;
      pll_held_r     <= 1'b0;
      lock_pending_r <= 1'b0;
      lock_lost_r    <= 1'b0;
      sample_r       <= '0;
      windows_r      <= '0;
      finish_r       <= 1'b0;
      done_r         <= '0;
    end else begin
      finish_r   <= 1'b0;
      pll_held_r <= pll_need_r;
      // A lock event ends the run before an abort of the same cycle, so the
      // record names the clock unit and not the watchdog.
      if (lock_end) begin
        finish_r       <= 1'b1;
        done_r         <= '0;
        done_r.status  <= lock_end_lost ? DONE_FAIL : DONE_SKIPPED;
        done_r.cause   <= lock_end_lost ? CAUSE_LOCK_LOSS : CAUSE_LOCK_TIMEOUT;
        done_r.detail  <= make_detail(i_codes, filtered_r, windows_r);
        pll_need_r     <= 1'b0;
        lock_pending_r <= 1'b0;
        state_r        <= TRACE_IDLE;
      end else if (lock_event || lock_pending_r) begin
        pll_need_r     <= 1'b0;
        lock_pending_r <= 1'b1;
        lock_lost_r    <= lock_cause_lost;
        case (state_r)
          TRACE_ORDER: state_r <= TRACE_CLIP;
          TRACE_CLIP: state_r <= TRACE_MEDIAN;
          default: state_r <= TRACE_CHECK;
        endcase
      end else if (state_r != TRACE_IDLE && i_abort) begin
        finish_r      <= 1'b1;
        done_r        <= '0;
        done_r.status <= DONE_ABORTED;
        done_r.cause  <= CAUSE_NONE;
        done_r.detail <= make_detail(i_codes, filtered_r, windows_r);
        pll_need_r    <= 1'b0;
        state_r       <= TRACE_IDLE;
      end else begin
        case (state_r)
          TRACE_IDLE: begin
            if (i_start) begin
              source_r  <= 1'b0;
              sample_r  <= '0;
              windows_r <= '0;
              state_r   <= TRACE_ISSUE;
            end
          end
          TRACE_ISSUE: begin
            if (i_meas_ready) begin
              state_r <= TRACE_WAIT;
            end
          end
          TRACE_WAIT: begin
            if (i_result_valid) begin
              windows_r <= windows_nxt;
              if (!i_result_ok) begin
                finish_r      <= 1'b1;
                done_r        <= '0;
                done_r.status <= DONE_FAIL;
                done_r.cause  <= CAUSE_INVALID_WINDOW;
                done_r.detail <= make_detail(i_codes, filtered_r, windows_nxt);
                pll_need_r    <= 1'b0;
                state_r       <= TRACE_IDLE;
              end else if (sample_r >= 8'd2) begin
                state_r <= TRACE_ORDER;
              end else begin
                state_r <= TRACE_NEXT;
              end
            end
          end
          TRACE_ORDER: begin
            state_r <= TRACE_CLIP;
          end
          TRACE_CLIP: begin
            state_r <= TRACE_MEDIAN;
          end
          TRACE_MEDIAN: begin
            state_r <= TRACE_CHECK;
          end
          TRACE_CHECK: begin
            if (filtered_r < low_limit || filtered_r > high_limit) begin
              finish_r      <= 1'b1;
              done_r        <= '0;
              done_r.status <= DONE_FAIL;
              done_r.cause  <= CAUSE_LIMIT;
              done_r.detail <= make_detail(i_codes, filtered_r, windows_r);
              pll_need_r    <= 1'b0;
              state_r       <= TRACE_IDLE;
            end else begin
              state_r <= TRACE_NEXT;
            end
          end
          TRACE_NEXT: begin
            if (sample_r != samples_r - 1'b1) begin
              sample_r <= sample_r + 1'b1;
              state_r  <= TRACE_ISSUE;
            end else if (!source_r) begin
              source_r   <= 1'b1;
              pll_need_r <= 1'b1;
              sample_r   <= '0;
              state_r    <= TRACE_ISSUE;
            end else begin
              finish_r      <= 1'b1;
              done_r        <= '0;
              done_r.status <= DONE_PASS;
              done_r.cause  <= CAUSE_NONE;
              done_r.detail <= make_detail(i_codes, filtered_r, windows_r);
              pll_need_r    <= 1'b0;
              state_r       <= TRACE_IDLE;
            end
          end
          default: begin
            state_r <= TRACE_IDLE;
          end
        endcase
      end
    end
  end

  // run parameters
  always_ff @(posedge i_clk) begin
    if (state_r == TRACE_IDLE && i_start) begin
      samples_r  <= i_fields.samples < SAMPLES_MIN ? SAMPLES_MIN : i_fields.samples;
      length_r   <= i_fields.window;
      osc_low_r  <= i_fields.osc_low;
      osc_high_r <= i_fields.osc_high;
      pll_low_r  <= i_fields.pll_low;
      pll_high_r <= i_fields.pll_high;
    end
  end

  // window history and filter
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      filtered_r <= '0;
    end else begin
      if (state_r == TRACE_IDLE && i_start) begin
        filtered_r <= '0;
      end
      if (state_r == TRACE_MEDIAN) begin
        filtered_r <= pair_low_r > clipped_r ? pair_low_r : clipped_r;
      end
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TRACE_WAIT && i_result_valid) begin
      oldest_r <= middle_r;
      middle_r <= newest_r;
      newest_r <= i_result_count;
    end
    if (state_r == TRACE_ORDER) begin
      pair_low_r  <= oldest_r < middle_r ? oldest_r : middle_r;
      pair_high_r <= oldest_r < middle_r ? middle_r : oldest_r;
    end
    if (state_r == TRACE_CLIP) begin
      clipped_r <= pair_high_r < newest_r ? pair_high_r : newest_r;
    end
  end

  assign o_busy = state_r != TRACE_IDLE;
  assign o_pll_need = pll_need_r;
  assign o_lock_stop = lock_event;
  assign o_meas_valid = state_r == TRACE_ISSUE;
  assign o_meas_source = source_r;
  assign o_meas_length = length_r;
  assign o_finish = finish_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == TRACE_IDLE);

  pll_need_only_for_pll :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    pll_need_r |-> source_r && state_r != TRACE_IDLE);

  filter_after_three :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    state_r == TRACE_ORDER |-> sample_r >= 8'd2);

  finish_single_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_r |=> !finish_r);

  lock_event_drops_need :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) lock_event |=> !pll_need_r);

  lock_event_ends_run :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_event |-> ##[1:4] finish_r && (done_r.cause == CAUSE_LOCK_LOSS ||
      done_r.cause == CAUSE_LOCK_TIMEOUT));

  lock_pending_only_in_filter :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    lock_pending_r |-> state_r == TRACE_CLIP || state_r == TRACE_MEDIAN ||
      state_r == TRACE_CHECK);
`endif

endmodule
