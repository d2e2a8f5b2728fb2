module mbst_osc_window
  import mbst_pkg::*;
#(
    parameter int COUNTER_W   = COUNT_W + 2,
    parameter int SYNC_STAGES = 2
) (
    input logic i_ref_clk,
    input logic i_ref_rst_n,

    // counter domains, raw
    input logic [COUNTER_W-1:0] i_osc_gray,
    input logic                 i_osc_running,
    input logic [COUNTER_W-1:0] i_pll_gray,
    input logic                 i_pll_running,

    // window control
    input  logic                i_start,
    input  logic                i_cancel,
    input  logic                i_source,
    input  logic [WINDOW_W-1:0] i_length,
    output logic                o_done,
    output logic [ COUNT_W-1:0] o_count,
    output logic                o_valid
);

  typedef enum logic [1:0] {
    WINDOW_IDLE,
    WINDOW_ARM,
    WINDOW_COUNT,
    WINDOW_FINISH
  } window_state_e;

  localparam logic [WINDOW_W-1:0] LENGTH_MIN = WINDOW_W'(MIN_WINDOW);
  localparam logic [WINDOW_W-1:0] LENGTH_MAX = WINDOW_W'(MAX_WINDOW);
  localparam logic [COUNTER_W-1:0] COUNT_LIMIT = COUNTER_W'((1 << COUNT_W) - 1);

  function automatic logic [COUNTER_W-1:0] gray_to_binary(input logic [COUNTER_W-1:0] gray);
    logic [COUNTER_W-1:0] binary;
    binary[COUNTER_W-1] = gray[COUNTER_W-1];
    for (int bit_index = COUNTER_W - 2; bit_index >= 0; bit_index--) begin
      binary[bit_index] = binary[bit_index+1] ^ gray[bit_index];
    end
    return binary;
  endfunction

  logic [COUNTER_W:0] osc_sync;
  logic [COUNTER_W:0] pll_sync;
  logic [COUNTER_W-1:0] osc_binary_r;
  logic [COUNTER_W-1:0] pll_binary_r;
  logic osc_running_r;
  logic pll_running_r;
  logic [COUNTER_W-1:0] sample_count;
  logic sample_running;

  window_state_e state_r;
  logic source_r;
  logic [WINDOW_W-1:0] length_r;
  logic [WINDOW_W-1:0] length_clamped;
  logic [WINDOW_W-1:0] timer_r;
  logic [COUNTER_W-1:0] first_r;
  logic [COUNTER_W-1:0] last_r;
  logic [COUNTER_W-1:0] difference;
  logic good_r;
  logic done_r;
  logic valid_r;
  logic [COUNT_W-1:0] count_r;

  // The pll clock can be faster than ref, so a sample is coherent only while
  // the skew between gray bits stays below one counted period. The
  // constraints bound these paths to 2.5 ns.
  mbst_sync #(
      .WIDTH(COUNTER_W + 1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_osc_sync (
      .i_clk(i_ref_clk),
      .i_rst_n(i_ref_rst_n),
      .i_d({i_osc_running, i_osc_gray}),
      .o_q(osc_sync)
  );

  mbst_sync #(
      .WIDTH(COUNTER_W + 1),
      .STAGES(SYNC_STAGES),
      .RESET_VALUE('0)
  ) u_pll_sync (
      .i_clk(i_ref_clk),
      .i_rst_n(i_ref_rst_n),
      .i_d({i_pll_running, i_pll_gray}),
      .o_q(pll_sync)
  );

  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      osc_running_r <= 1'b0;
      pll_running_r <= 1'b0;
    end else begin
      osc_running_r <= osc_sync[COUNTER_W];
      pll_running_r <= pll_sync[COUNTER_W];
    end
  end

  always_ff @(posedge i_ref_clk) begin
    osc_binary_r <= gray_to_binary(osc_sync[COUNTER_W-1:0]);
    pll_binary_r <= gray_to_binary(pll_sync[COUNTER_W-1:0]);
  end

  assign sample_count   = source_r ? pll_binary_r : osc_binary_r;
  assign sample_running = source_r ? pll_running_r : osc_running_r;

  // window length within the legal range
  always_comb begin
    if (i_length < LENGTH_MIN) begin
      length_clamped = LENGTH_MIN;
    end else if (i_length > LENGTH_MAX) begin
      length_clamped = LENGTH_MAX;
    end else begin
      length_clamped = i_length;
    end
  end

  // The window opens at the first sample with the running flag up, waiting at
  // most one window length, and any sample with the flag down spoils it.
  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      state_r <= WINDOW_IDLE;
      good_r  <= 1'b0;
    end else begin
      case (state_r)
        WINDOW_IDLE: begin
          if (i_start && !i_cancel) begin
            state_r <= WINDOW_ARM;
          end
        end
        WINDOW_ARM: begin
          if (i_cancel) begin
            state_r <= WINDOW_IDLE;
          end else if (sample_running) begin
            good_r  <= 1'b1;
            state_r <= WINDOW_COUNT;
          end else if (timer_r == '0) begin
            good_r  <= 1'b0;
            state_r <= WINDOW_FINISH;
          end
        end
        WINDOW_COUNT: begin
          if (i_cancel) begin
            state_r <= WINDOW_IDLE;
          end else if (!sample_running) begin
            good_r  <= 1'b0;
            state_r <= WINDOW_FINISH;
          end else if (timer_r == '0) begin
            state_r <= WINDOW_FINISH;
          end
        end
        default: begin
          state_r <= WINDOW_IDLE;
        end
      endcase
    end
  end

  // window timer and samples
  always_ff @(posedge i_ref_clk) begin
    case (state_r)
      WINDOW_IDLE: begin
        source_r <= i_source;
        length_r <= length_clamped;
        timer_r  <= length_clamped;
      end
      WINDOW_ARM: begin
        first_r <= sample_count;
        if (sample_running) begin
          timer_r <= length_r - 1'b1;
        end else begin
          timer_r <= timer_r - 1'b1;
        end
      end
      WINDOW_COUNT: begin
        last_r  <= sample_count;
        timer_r <= timer_r - 1'b1;
      end
      default: begin
        timer_r <= timer_r;
      end
    endcase
  end

  // saturated count
  assign difference = last_r - first_r;

  always_ff @(posedge i_ref_clk) begin
    if (!i_ref_rst_n) begin
      done_r  <= 1'b0;
      valid_r <= 1'b0;
    end else begin
      done_r <= state_r == WINDOW_FINISH;
      if (state_r == WINDOW_FINISH) begin
        valid_r <= good_r;
      end
    end
  end

  always_ff @(posedge i_ref_clk) begin
    if (state_r == WINDOW_FINISH) begin
      if (!good_r) begin
        count_r <= '0;
      end else if (difference > COUNT_LIMIT) begin
        count_r <= COUNT_LIMIT[COUNT_W-1:0];
      end else begin
        count_r <= difference[COUNT_W-1:0];
      end
    end
  end

  assign o_done  = done_r;
  assign o_count = count_r;
  assign o_valid = valid_r;

`ifndef SYNTHESIS
  start_when_idle :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    i_start |-> state_r == WINDOW_IDLE);

  length_in_range :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    state_r != WINDOW_IDLE |-> length_r >= LENGTH_MIN && length_r <= LENGTH_MAX);

  invalid_has_no_count :
  assert property (@(posedge i_ref_clk) disable iff (!i_ref_rst_n)
    o_done && !o_valid |-> o_count == '0);
`endif

endmodule
