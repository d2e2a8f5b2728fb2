module mbst_bira_crc #(
    parameter int BYTES = 12
) (
    input logic [8*BYTES-1:0] i_data,
    output logic [31:0] o_crc
);

  // reflected CRC-32, bytes in ascending order, each byte from bit 0
  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;

  always_comb begin
    logic [31:0] crc;
    crc = '1;
    for (int bit_index = 0; bit_index < 8 * BYTES; bit_index++) begin
      crc = (crc >> 1) ^ (POLYNOMIAL & {32{crc[0] ^ i_data[bit_index]}});
    end
    o_crc = ~crc;
  end

endmodule
