module mbst_osc
  import mbst_pkg::*;
#(
    parameter bit OSC_EN = 1'b1
) (
    input logic i_clk,
    input logic i_rst_n,
    input logic i_ref_clk,
    input logic i_ref_rst_n,
    input logic i_osc_clk,
    input logic i_osc_rst_n,
    input logic i_pll_obs_clk,
    input logic i_pll_obs_rst_n,

    // slot
    input  logic        i_start_valid,
    input  slot_start_t i_start,
    input  logic        i_abort,
    output logic        o_done_valid,
    input  logic        i_done_ready,
    output slot_done_t  o_done,

    // trim table and codes
    input  logic                                        i_trim_table_write,
    input  logic        [TRIM_TABLE_ENTRIES*TEMP_W-1:0] i_trim_table_data,
    input  logic        [   COARSE_W+FINE_W+TEMP_W-1:0] i_fuse_trim,
    input  logic                                        i_fuse_load_done,
    output trim_codes_t                                 o_trim_codes,

    // pll
    output logic o_pll_need,
    input  logic i_pll_ready,
    input  logic i_lock_timeout,
    input  logic i_lock_lost,

    output fault_vec_t o_fault_events
);

  if (OSC_EN) begin : g_osc

    localparam int COUNTER_W = COUNT_W + 2;
    localparam int SYNC_STAGES = 2;

    // counter domains
    logic [COUNTER_W-1:0] osc_gray;
    logic osc_running;
    logic [COUNTER_W-1:0] pll_gray;
    logic pll_running;

    // ref domain
    logic ref_start;
    logic ref_cancel;
    logic ref_source;
    logic [WINDOW_W-1:0] ref_length;
    logic ref_done;
    logic [COUNT_W-1:0] ref_count;
    logic ref_valid;

    // core side of the crossing
    logic meas_valid;
    logic meas_source;
    logic [WINDOW_W-1:0] meas_length;
    logic meas_allowed;
    logic meas_issue;
    logic meas_ready;
    logic meas_discard;
    logic rsp_valid;
    logic [COUNT_W-1:0] rsp_count;
    logic rsp_ok;
    logic result_ok;
    logic pll_window_r;
    logic pll_lost_r;
    logic unused_start;

    // runs
    logic run_busy;
    logic start_trim;
    logic start_trace;
    logic start_other;
    logic trim_busy;
    logic trim_finish;
    logic trim_meas_valid;
    logic [WINDOW_W-1:0] trim_meas_length;
    trim_codes_t trim_codes;
    slot_done_t trim_done;
    logic trace_busy;
    logic trace_finish;
    logic trace_lock_stop;
    logic trace_pll_need;
    logic trace_meas_valid;
    logic trace_meas_source;
    logic [WINDOW_W-1:0] trace_meas_length;
    slot_done_t trace_done;

    // outputs
    logic [TRIM_TABLE_ENTRIES*TEMP_W-1:0] table_r;
    trim_codes_t fuse_codes;
    trim_codes_t codes_r;
    logic own_codes_r;
    logic done_valid_r;
    slot_done_t done_r;

    assign fuse_codes = trim_codes_t'(i_fuse_trim);

    mbst_osc_counter #(
        .WIDTH(COUNTER_W)
    ) u_osc_counter (
        .i_clk(i_osc_clk),
        .i_rst_n(i_osc_rst_n),
        .o_gray(osc_gray),
        .o_running(osc_running)
    );

    mbst_osc_counter #(
        .WIDTH(COUNTER_W)
    ) u_pll_counter (
        .i_clk(i_pll_obs_clk),
        .i_rst_n(i_pll_obs_rst_n),
        .o_gray(pll_gray),
        .o_running(pll_running)
    );

    mbst_osc_window #(
        .COUNTER_W  (COUNTER_W),
        .SYNC_STAGES(SYNC_STAGES)
    ) u_window (
        .i_ref_clk(i_ref_clk),
        .i_ref_rst_n(i_ref_rst_n),
        .i_osc_gray(osc_gray),
        .i_osc_running(osc_running),
        .i_pll_gray(pll_gray),
        .i_pll_running(pll_running),
        .i_start(ref_start),
        .i_cancel(ref_cancel),
        .i_source(ref_source),
        .i_length(ref_length),
        .o_done(ref_done),
        .o_count(ref_count),
        .o_valid(ref_valid)
    );

    mbst_osc_handshake #(
        .SYNC_STAGES(SYNC_STAGES)
    ) u_handshake (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_cmd_valid(meas_issue),
        .o_cmd_ready(meas_ready),
        .i_cmd_source(meas_source),
        .i_cmd_length(meas_length),
        .i_discard(meas_discard),
        .o_rsp_valid(rsp_valid),
        .o_rsp_count(rsp_count),
        .o_rsp_ok(rsp_ok),
        .i_ref_clk(i_ref_clk),
        .i_ref_rst_n(i_ref_rst_n),
        .o_ref_start(ref_start),
        .o_ref_cancel(ref_cancel),
        .o_ref_source(ref_source),
        .o_ref_length(ref_length),
        .i_ref_done(ref_done),
        .i_ref_count(ref_count),
        .i_ref_ok(ref_valid)
    );

    // one run at a time, by kind
    assign unused_start = ^{i_start.entry, i_start.run, i_start.online, i_start.desc.common};
    assign run_busy = trim_busy || trace_busy;
    assign start_trim = i_start_valid && i_start.desc.common.kind == KIND_TRIM;
    assign start_trace = i_start_valid && i_start.desc.common.kind == KIND_TRACE;
    assign start_other = i_start_valid && !start_trim && !start_trace;

    mbst_osc_trim u_trim (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start(start_trim),
        .i_fields(i_start.desc.fields.trim),
        .i_abort(i_abort),
        .i_fuse_temp(fuse_codes.temp),
        .i_table(table_r),
        .o_busy(trim_busy),
        .o_codes(trim_codes),
        .o_meas_valid(trim_meas_valid),
        .o_meas_length(trim_meas_length),
        .i_meas_ready(meas_issue),
        .i_result_valid(rsp_valid),
        .i_result_count(rsp_count),
        .i_result_ok(result_ok),
        .o_finish(trim_finish),
        .o_done(trim_done)
    );

    mbst_osc_trace u_trace (
        .i_clk(i_clk),
        .i_rst_n(i_rst_n),
        .i_start(start_trace),
        .i_fields(i_start.desc.fields.trace),
        .i_abort(i_abort),
        .i_lock_timeout(i_lock_timeout),
        .i_lock_lost(i_lock_lost),
        .i_codes(codes_r),
        .o_busy(trace_busy),
        .o_pll_need(trace_pll_need),
        .o_lock_stop(trace_lock_stop),
        .o_meas_valid(trace_meas_valid),
        .o_meas_source(trace_meas_source),
        .o_meas_length(trace_meas_length),
        .i_meas_ready(meas_issue),
        .i_result_valid(rsp_valid),
        .i_result_count(rsp_count),
        .i_result_ok(result_ok),
        .o_finish(trace_finish),
        .o_done(trace_done)
    );

    // A pll window is issued only with the pll ready, and a drop of ready at
    // any time before its result comes back makes that window invalid.
    assign meas_valid = trim_meas_valid || trace_meas_valid;
    assign meas_source = trace_meas_valid && trace_meas_source;
    assign meas_length = trace_meas_valid ? trace_meas_length : trim_meas_length;
    assign meas_allowed = !meas_source || i_pll_ready;
    assign meas_issue = meas_valid && meas_ready && meas_allowed && !i_abort && !trace_lock_stop;
    assign meas_discard = (i_abort && run_busy) || trace_lock_stop;
    assign result_ok = rsp_ok && !(pll_window_r && (pll_lost_r || !i_pll_ready));

    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        pll_window_r <= 1'b0;
        pll_lost_r   <= 1'b0;
      end else if (meas_issue) begin
        pll_window_r <= meas_source;
        pll_lost_r   <= 1'b0;
      end else if (pll_window_r && !i_pll_ready) begin
        pll_lost_r <= 1'b1;
      end
    end

    // trim table
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        table_r <= '0;
      end else if (i_trim_table_write) begin
        table_r <= i_trim_table_data;
      end
    end

    // Trim outputs follow the trial codes during a trim, keep the codes of a
    // passing trim, and otherwise show the fuse codes. A trace leaves them as
    // they are.
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        own_codes_r <= 1'b0;
        codes_r     <= fuse_codes;
      end else begin
        if (trim_finish) begin
          own_codes_r <= trim_done.status == DONE_PASS;
        end
        if (trim_busy || trim_finish) begin
          codes_r <= trim_codes;
        end else if (!own_codes_r) begin
          codes_r <= fuse_codes;
        end
      end
    end

    // completion
    always_ff @(posedge i_clk) begin
      if (!i_rst_n) begin
        done_valid_r <= 1'b0;
        done_r       <= '0;
      end else begin
        if (trim_finish) begin
          done_valid_r <= 1'b1;
          done_r       <= trim_done;
        end else if (trace_finish) begin
          done_valid_r <= 1'b1;
          done_r       <= trace_done;
        end else if (start_other) begin
          done_valid_r  <= 1'b1;
          done_r        <= '0;
          done_r.status <= DONE_SKIPPED;
          done_r.cause  <= CAUSE_NONE;
        end else if (done_valid_r && i_done_ready) begin
          done_valid_r <= 1'b0;
        end
      end
    end

    assign o_done_valid = done_valid_r;
    assign o_done = done_r;
    assign o_trim_codes = codes_r;
    assign o_pll_need = trace_pll_need;
    assign o_fault_events = '0;

`ifndef SYNTHESIS
    start_only_when_idle :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      i_start_valid |-> !run_busy && !done_valid_r && !trim_finish && !trace_finish);

    start_after_fuse_load :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start_valid |-> i_fuse_load_done);

    done_held_until_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      done_valid_r && !i_done_ready |=> done_valid_r && $stable(
        done_r
    ));

    one_run_at_a_time :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !(trim_busy && trace_busy));

    pll_window_needs_ready :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      meas_issue && meas_source |-> i_pll_ready && trace_pll_need);

    lock_event_releases_pll :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trace_lock_stop |-> !meas_issue ##1 !o_pll_need);

    lock_timeout_ends_trace :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trace_lock_stop && !i_lock_lost |-> ##[1:4] trace_finish &&
        trace_done.status == DONE_SKIPPED && trace_done.cause == CAUSE_LOCK_TIMEOUT);

    lock_loss_ends_trace :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      trace_lock_stop && i_lock_lost |-> ##[1:4] trace_finish &&
        trace_done.status == DONE_FAIL && trace_done.cause == CAUSE_LOCK_LOSS);

    trace_keeps_codes :
    assert property (@(posedge i_clk) disable iff (!i_rst_n) !trim_finish |=> $stable(own_codes_r));

    trimmed_codes_held :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      own_codes_r && !trim_busy && !trim_finish |=> $stable(
        codes_r
    ));

    fuse_codes_unless_trimmed :
    assert property (@(posedge i_clk) disable iff (!i_rst_n)
      !own_codes_r && !trim_busy && !trim_finish |=> codes_r == $past(
        fuse_codes
    ));
`endif

  end else begin : g_no_osc

    logic unused_inputs;

    assign unused_inputs = ^{i_ref_clk, i_ref_rst_n, i_osc_clk, i_osc_rst_n, i_pll_obs_clk,
                             i_pll_obs_rst_n, i_start_valid, i_start, i_abort, i_done_ready,
                             i_trim_table_write, i_trim_table_data, i_fuse_load_done, i_pll_ready,
                             i_lock_timeout, i_lock_lost, i_clk, i_rst_n};

    assign o_done_valid = 1'b0;
    assign o_done = '0;
    assign o_trim_codes = trim_codes_t'(i_fuse_trim);
    assign o_pll_need = 1'b0;
    assign o_fault_events = '0;

  end

endmodule
