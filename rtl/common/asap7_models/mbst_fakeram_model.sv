module mbst_fakeram_model #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 256
) (
    input  logic                     clk,
    input  logic                     ce_in,
    input  logic                     we_in,
    input  logic [$clog2(DEPTH)-1:0] addr_in,
    input  logic [        WIDTH-1:0] wd_in,
    output logic [        WIDTH-1:0] rd_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // A write returns the old word and a disabled cycle leaves the output
  // unknown, as in the platform model, so the wrapper must not rely on either.
  always_ff @(posedge clk) begin
    if (ce_in) begin
      if (we_in) begin
        mem_r[addr_in] <= wd_in;
      end
      rd_out <= mem_r[addr_in];
    end else begin
      rd_out <= 'x;
    end
  end

endmodule
