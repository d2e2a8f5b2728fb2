module mbst_sync #(
    parameter int WIDTH = 1,
    parameter int STAGES = 2,
    parameter logic [WIDTH-1:0] RESET_VALUE = '0
) (
    input  logic             i_clk,
    input  logic             i_rst_n,
    input  logic [WIDTH-1:0] i_d,
    output logic [WIDTH-1:0] o_q
);

  logic [WIDTH-1:0] stage_r[STAGES];

  always_ff @(posedge i_clk) begin
    if (!i_rst_n) begin
      for (int stage = 0; stage < STAGES; stage++) begin
        stage_r[stage] <= RESET_VALUE;
      end
    end else begin
      stage_r[0] <= i_d;
      for (int stage = 1; stage < STAGES; stage++) begin
        stage_r[stage] <= stage_r[stage-1];
      end
    end
  end

  assign o_q = stage_r[STAGES-1];

  // parameter checks
  if (WIDTH < 1) begin : g_width_check
    $error("mbst_sync: WIDTH must be at least 1");
  end
  if (STAGES < 2) begin : g_stages_check
    $error("mbst_sync: STAGES must be at least 2");
  end

endmodule
