module mbst_reset_sync #(
    parameter int STAGES = 2
) (
    input  logic i_clk,
    input  logic i_rst_n,
    output logic o_rst_n
);

  logic [STAGES-1:0] stage_r;

  // asserted at once, released after STAGES rising edges
  always_ff @(posedge i_clk or negedge i_rst_n) begin
    if (!i_rst_n) begin
      stage_r <= '0;
    end else begin
      stage_r <= {stage_r[STAGES-2:0], 1'b1};
    end
  end

  assign o_rst_n = stage_r[STAGES-1];

  // parameter checks
  if (STAGES < 2) begin : g_stages_check
    $error("mbst_reset_sync: STAGES must be at least 2");
  end

endmodule
