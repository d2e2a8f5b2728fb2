module mbst_osc_trim
  import mbst_pkg::*;
#(
    parameter int SETTLE_CYCLES = 64
) (
    input logic i_clk,
    input logic i_rst_n,

    // run control
    input  logic                                         i_start,
    input  trim_fields_t                                 i_fields,
    input  logic                                         i_abort,
    input  logic         [                   TEMP_W-1:0] i_fuse_temp,
    input  logic         [TRIM_TABLE_ENTRIES*TEMP_W-1:0] i_table,
    output logic                                         o_busy,
    output trim_codes_t                                  o_codes,

    // windows
    output logic                o_meas_valid,
    output logic [WINDOW_W-1:0] o_meas_length,
    input  logic                i_meas_ready,
    input  logic                i_result_valid,
    input  logic [ COUNT_W-1:0] i_result_count,
    input  logic                i_result_ok,

    // completion
    output logic       o_finish,
    output slot_done_t o_done
);

  typedef enum logic [3:0] {
    TRIM_IDLE,
    TRIM_TRIAL,
    TRIM_SETTLE,
    TRIM_ISSUE,
    TRIM_WAIT,
    TRIM_INSERT,
    TRIM_DECIDE,
    TRIM_TEMP,
    TRIM_ERROR,
    TRIM_MULTIPLY,
    TRIM_ACCUMULATE,
    TRIM_STEP,
    TRIM_APPLY,
    TRIM_CHECK
  } trim_state_e;

  localparam int SETTLE_W = $clog2(SETTLE_CYCLES + 1);
  localparam logic [SETTLE_W-1:0] SETTLE_END = SETTLE_W'(SETTLE_CYCLES);
  localparam int SORT_DEPTH = 5;
  localparam int WINDOW_LIMIT = 30;
  localparam logic [2:0] COARSE_SAMPLES = 3'd3;
  localparam logic [2:0] FINE_SAMPLES = 3'd5;
  localparam logic [1:0] LAST_ROUND = 2'd2;
  localparam int RECIPROCAL_W = 16;
  localparam int RECIPROCAL_FRACTION = 12;
  localparam int ERROR_W = COUNT_W + 1;
  localparam int PARTIAL_W = ERROR_W + RECIPROCAL_W / 2 + 1;
  localparam int PRODUCT_W = ERROR_W + RECIPROCAL_W + 1;
  localparam int STEP_FULL_W = PRODUCT_W - RECIPROCAL_FRACTION;
  localparam int STEP_W = 9;
  localparam int SUM_W = 10;
  localparam logic [FINE_W-1:0] FINE_MID = FINE_W'(1 << (FINE_W - 1));
  localparam logic [FINE_W-1:0] FINE_TOP = '1;
  localparam logic signed [PRODUCT_W-1:0] ROUNDING = PRODUCT_W'(1 << (RECIPROCAL_FRACTION - 1));
  localparam logic signed [STEP_W-1:0] STEP_HIGH = signed'({1'b0, {(STEP_W - 1) {1'b1}}});
  localparam logic signed [STEP_W-1:0] STEP_LOW = signed'({1'b1, {(STEP_W - 1) {1'b0}}});
  localparam logic signed [SUM_W-1:0] SUM_TOP = signed'({{(SUM_W - FINE_W) {1'b0}}, FINE_TOP});
  localparam logic [COARSE_W-1:0] COARSE_ONE = {{(COARSE_W - 1) {1'b0}}, 1'b1};

  trim_state_e state_r;
  logic [SETTLE_W-1:0] settle_r;

  // run parameters
  logic [COUNT_W-1:0] target_r;
  logic [RECIPROCAL_W-1:0] reciprocal_r;
  logic [TRIM_TOLERANCE_W-1:0] tolerance_r;
  logic [WINDOW_W-1:0] length_r;
  logic [TEMP_W-1:0] fuse_temp_r;

  // search state
  logic fine_phase_r;
  logic [$clog2(COARSE_W)-1:0] bit_r;
  logic [1:0] round_r;
  logic [COARSE_W-1:0] coarse_r;
  logic [FINE_W-1:0] fine_r;
  logic [TEMP_W-1:0] temp_r;
  trim_codes_t codes_r;
  logic [2:0] taken_r;
  logic [2:0] needed;
  logic [7:0] windows_r;
  logic [7:0] windows_nxt;
  logic [COUNT_W-1:0] median_r;

  logic [TEMP_W-1:0] table_entries[TRIM_TABLE_ENTRIES];

  // median sort
  logic [COUNT_W-1:0] sorted_r[SORT_DEPTH];
  logic [SORT_DEPTH-1:0] greater_r;
  logic [COUNT_W-1:0] value_r;

  // fine step arithmetic
  logic signed [ERROR_W-1:0] error_r;
  logic signed [PARTIAL_W-1:0] partial_high_r;
  logic signed [PARTIAL_W-1:0] partial_low_r;
  logic signed [PRODUCT_W-1:0] product_r;
  logic signed [STEP_FULL_W-1:0] step_full;
  logic signed [STEP_W-1:0] step_r;
  logic signed [SUM_W-1:0] fine_sum;
  logic signed [ERROR_W-1:0] tolerance_signed;
  logic within_tolerance;

  // completion
  logic finish_r;
  slot_done_t done_r;

  logic unused_fields;

  assign unused_fields = ^i_fields.reserved;

  for (genvar entry = 0; entry < TRIM_TABLE_ENTRIES; entry++) begin : g_table
    assign table_entries[entry] = i_table[entry*TEMP_W+:TEMP_W];
  end

  assign needed = fine_phase_r ? FINE_SAMPLES : COARSE_SAMPLES;
  assign windows_nxt = windows_r == '1 ? windows_r : windows_r + 1'b1;

  assign step_full = STEP_FULL_W'(product_r >>> RECIPROCAL_FRACTION);
  assign fine_sum = SUM_W'(signed'({1'b0, fine_r})) + SUM_W'(step_r);
  assign tolerance_signed = ERROR_W'(signed'({1'b0, tolerance_r}));
  assign within_tolerance = error_r <= tolerance_signed && error_r >= -tolerance_signed;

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

  // search sequence
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      state_r      <= TRIM_IDLE;
      fine_phase_r <= 1'b0;
      bit_r        <= '0;
      round_r      <= '0;
      taken_r      <= '0;
      settle_r     <= '0;
      windows_r    <= '0;
      finish_r     <= 1'b0;
      done_r       <= '0;
    end else begin
      finish_r <= 1'b0;
      if (state_r != TRIM_IDLE && i_abort) begin
        finish_r      <= 1'b1;
        done_r        <= '0;
        done_r.status <= DONE_ABORTED;
        done_r.cause  <= CAUSE_NONE;
        done_r.detail <= make_detail(codes_r, median_r, windows_r);
        state_r       <= TRIM_IDLE;
      end else begin
        case (state_r)
          TRIM_IDLE: begin
            if (i_start) begin
              fine_phase_r <= 1'b0;
              bit_r        <= ($clog2(COARSE_W))'(COARSE_W - 1);
              windows_r    <= '0;
              state_r      <= TRIM_TRIAL;
            end
          end
          TRIM_TRIAL: begin
            taken_r  <= '0;
            settle_r <= '0;
            state_r  <= TRIM_SETTLE;
          end
          // the oscillator settles on new codes before their first window
          TRIM_SETTLE: begin
            settle_r <= settle_r + 1'b1;
            if (settle_r == SETTLE_END) begin
              state_r <= TRIM_ISSUE;
            end
          end
          TRIM_ISSUE: begin
            if (i_meas_ready) begin
              state_r <= TRIM_WAIT;
            end
          end
          TRIM_WAIT: begin
            if (i_result_valid) begin
              windows_r <= windows_nxt;
              if (!i_result_ok) begin
                finish_r      <= 1'b1;
                done_r        <= '0;
                done_r.status <= DONE_FAIL;
                done_r.cause  <= CAUSE_INVALID_WINDOW;
                done_r.detail <= make_detail(codes_r, median_r, windows_nxt);
                state_r       <= TRIM_IDLE;
              end else begin
                state_r <= TRIM_INSERT;
              end
            end
          end
          TRIM_INSERT: begin
            taken_r <= taken_r + 1'b1;
            if (taken_r == needed - 1'b1) begin
              state_r <= fine_phase_r ? TRIM_ERROR : TRIM_DECIDE;
            end else begin
              state_r <= TRIM_ISSUE;
            end
          end
          TRIM_DECIDE: begin
            if (bit_r == '0) begin
              state_r <= TRIM_TEMP;
            end else begin
              bit_r   <= bit_r - 1'b1;
              state_r <= TRIM_TRIAL;
            end
          end
          TRIM_TEMP: begin
            fine_phase_r <= 1'b1;
            round_r      <= '0;
            state_r      <= TRIM_TRIAL;
          end
          TRIM_ERROR: begin
            state_r <= round_r == LAST_ROUND ? TRIM_CHECK : TRIM_MULTIPLY;
          end
          TRIM_MULTIPLY: begin
            state_r <= TRIM_ACCUMULATE;
          end
          TRIM_ACCUMULATE: begin
            state_r <= TRIM_STEP;
          end
          TRIM_STEP: begin
            state_r <= TRIM_APPLY;
          end
          TRIM_APPLY: begin
            round_r <= round_r + 1'b1;
            state_r <= TRIM_TRIAL;
          end
          TRIM_CHECK: begin
            finish_r      <= 1'b1;
            done_r        <= '0;
            done_r.status <= within_tolerance ? DONE_PASS : DONE_FAIL;
            done_r.cause  <= within_tolerance ? CAUSE_NONE : CAUSE_TOLERANCE;
            done_r.detail <= make_detail(codes_r, median_r, windows_r);
            state_r       <= TRIM_IDLE;
          end
          default: begin
            state_r <= TRIM_IDLE;
          end
        endcase
      end
    end
  end

  // run parameters and codes
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      coarse_r <= '0;
      fine_r   <= FINE_MID;
      temp_r   <= '0;
      codes_r  <= '0;
      median_r <= '0;
    end else begin
      case (state_r)
        // The first trial code is loaded with the start, so the trim outputs
        // never show the codes of an earlier run.
        TRIM_IDLE: begin
          if (i_start) begin
            coarse_r       <= '0;
            fine_r         <= FINE_MID;
            median_r       <= '0;
            codes_r.coarse <= COARSE_ONE << (COARSE_W - 1);
            codes_r.fine   <= FINE_MID;
            codes_r.temp   <= i_fuse_temp;
          end
        end
        TRIM_TRIAL: begin
          if (fine_phase_r) begin
            codes_r.coarse <= coarse_r;
            codes_r.fine   <= fine_r;
            codes_r.temp   <= temp_r;
          end else begin
            codes_r.coarse <= coarse_r | (COARSE_ONE << bit_r);
            codes_r.fine   <= FINE_MID;
            codes_r.temp   <= fuse_temp_r;
          end
        end
        TRIM_DECIDE: begin
          median_r <= sorted_r[1];
          if (sorted_r[1] <= target_r) begin
            coarse_r <= codes_r.coarse;
          end
        end
        TRIM_TEMP: begin
          temp_r <= table_entries[coarse_r];
          fine_r <= FINE_MID;
        end
        TRIM_ERROR: begin
          median_r <= sorted_r[2];
        end
        TRIM_APPLY: begin
          if (fine_sum < 0) begin
            fine_r <= '0;
          end else if (fine_sum > SUM_TOP) begin
            fine_r <= FINE_TOP;
          end else begin
            fine_r <= fine_sum[FINE_W-1:0];
          end
        end
        default: begin
          fine_r <= fine_r;
        end
      endcase
    end
  end

  always_ff @(posedge i_clk) begin
    if (state_r == TRIM_IDLE && i_start) begin
      target_r     <= i_fields.target_count;
      reciprocal_r <= i_fields.reciprocal;
      tolerance_r  <= i_fields.tolerance;
      length_r     <= i_fields.window;
      fuse_temp_r  <= i_fuse_temp;
    end
  end

  // insertion sort of the window counts of one decision
  always_ff @(posedge i_clk) begin
    if (state_r == TRIM_WAIT) begin
      value_r <= i_result_count;
      for (int slot = 0; slot < SORT_DEPTH; slot++) begin
        greater_r[slot] <= slot >= int'(taken_r) || sorted_r[slot] > i_result_count;
      end
    end
    if (state_r == TRIM_INSERT) begin
      if (greater_r[0]) begin
        sorted_r[0] <= value_r;
      end
      for (int slot = 1; slot < SORT_DEPTH; slot++) begin
        if (greater_r[slot]) begin
          sorted_r[slot] <= greater_r[slot-1] ? sorted_r[slot-1] : value_r;
        end
      end
    end
  end

  // fine step, split so the multiply fits one cycle
  always_ff @(posedge i_clk) begin
    if (state_r == TRIM_ERROR) begin
      error_r <= signed'({1'b0, target_r}) - signed'({1'b0, sorted_r[2]});
    end
    if (state_r == TRIM_MULTIPLY) begin
      partial_high_r <= PARTIAL_W'(error_r) * PARTIAL_W'(signed'({1'b0, reciprocal_r[15:8]}));
      partial_low_r  <= PARTIAL_W'(error_r) * PARTIAL_W'(signed'({1'b0, reciprocal_r[7:0]}));
    end
    if (state_r == TRIM_ACCUMULATE) begin
      product_r <= (PRODUCT_W'(partial_high_r) <<< 8) + PRODUCT_W'(partial_low_r) + ROUNDING;
    end
    if (state_r == TRIM_STEP) begin
      if (step_full > STEP_FULL_W'(STEP_HIGH)) begin
        step_r <= STEP_HIGH;
      end else if (step_full < STEP_FULL_W'(STEP_LOW)) begin
        step_r <= STEP_LOW;
      end else begin
        step_r <= signed'(step_full[STEP_W-1:0]);
      end
    end
  end

  assign o_busy = state_r != TRIM_IDLE;
  assign o_codes = codes_r;
  assign o_meas_valid = state_r == TRIM_ISSUE;
  assign o_meas_length = length_r;
  assign o_finish = finish_r;
  assign o_done = done_r;

`ifndef SYNTHESIS
  window_budget :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) int'(windows_r) <= WINDOW_LIMIT);

  result_only_when_waiting :
  assert property (@(posedge i_clk) disable iff (!i_rst_n)
    i_result_valid |-> state_r == TRIM_WAIT || state_r == TRIM_IDLE);

  start_when_idle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) i_start |-> state_r == TRIM_IDLE);

  finish_single_cycle :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) finish_r |=> !finish_r);
`endif

endmodule
