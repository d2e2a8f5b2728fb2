module mbst_fakeregfile_model #(
    parameter int WIDTH = 64,
    parameter int DEPTH = 64
) (
    input  logic                     wclk,
    input  logic                     wen_in,
    input  logic [$clog2(DEPTH)-1:0] waddr_in,
    input  logic [        WIDTH-1:0] wdata_in,
    input  logic [        WIDTH-1:0] wmask_in,
    input  logic                     rclk,
    input  logic                     ren_in,
    input  logic [$clog2(DEPTH)-1:0] raddr_in,
    output logic [        WIDTH-1:0] rdata_out
);

  logic [WIDTH-1:0] mem_r[DEPTH];

  // write port, mask bit set means written
  always_ff @(posedge wclk) begin
    if (wen_in) begin
      mem_r[waddr_in] <= (wdata_in & wmask_in) | (mem_r[waddr_in] & ~wmask_in);
    end
  end

  // A read of the word being written returns the old word, and a cycle
  // without a read leaves the output unknown.
  always_ff @(posedge rclk) begin
    if (ren_in) begin
      rdata_out <= mem_r[raddr_in];
    end else begin
      rdata_out <= 'x;
    end
  end

endmodule
