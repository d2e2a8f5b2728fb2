module mbst_formal_jtag_bridge_clocks (
    input  logic       i_clk,
    input  logic       i_tck,
    output logic       o_first,
    output logic       o_clk_past,
    output logic       o_tck_past,
    output logic [3:0] o_core_edges
);

  logic       first_r = 1'b1;
  logic       clk_r;
  logic       tck_r;
  logic [3:0] core_edges_r = '0;

  // solver steps, with the core clock edges since the last rise of TCK
  always_ff @($global_clock) begin
    first_r <= 1'b0;
    clk_r   <= i_clk;
    tck_r   <= i_tck;
    if (i_tck && !tck_r) begin
      core_edges_r <= '0;
    end else if (i_clk && !clk_r && core_edges_r != 4'd15) begin
      core_edges_r <= core_edges_r + 1'b1;
    end
  end

  assign o_first = first_r;
  assign o_clk_past = clk_r;
  assign o_tck_past = tck_r;
  assign o_core_edges = core_edges_r;

endmodule
