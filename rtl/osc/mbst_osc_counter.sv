module mbst_osc_counter #(
    parameter int WIDTH = 22,
    parameter int RUN_DELAY = 16
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    output logic [WIDTH-1:0] o_gray,
    output logic             o_running
);

  localparam int DELAY_W = $clog2(RUN_DELAY + 1);
  localparam logic [DELAY_W-1:0] DELAY_END = DELAY_W'(RUN_DELAY);

  logic [WIDTH-1:0] binary_r;
  logic [WIDTH-1:0] binary_nxt;
  logic [WIDTH-1:0] gray_r;
  logic [DELAY_W-1:0] delay_r;
  logic running_r;

  // binary count and its gray copy
  assign binary_nxt = binary_r + 1'b1;

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      binary_r <= '0;
      gray_r   <= '0;
    end else begin
      binary_r <= binary_nxt;
      gray_r   <= binary_nxt ^ (binary_nxt >> 1);
    end
  end

  // The flag stays low for RUN_DELAY cycles after reset, so a reset shorter
  // than a ref period still leaves a low pulse the ref sampler cannot miss.
  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      delay_r   <= '0;
      running_r <= 1'b0;
    end else if (delay_r != DELAY_END) begin
      delay_r <= delay_r + 1'b1;
    end else begin
      running_r <= 1'b1;
    end
  end

  assign o_gray    = gray_r;
  assign o_running = running_r;

`ifndef SYNTHESIS
  // one bit changes per counted cycle
  gray_single_step :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) $past(
      i_rst_n
  ) |-> $onehot(
      gray_r ^ $past(gray_r)
  ));

  running_after_delay :
  assert property (@(posedge i_clk) disable iff (!i_rst_n) running_r |-> delay_r == DELAY_END);
`endif

endmodule
