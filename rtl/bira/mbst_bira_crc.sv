module mbst_bira_crc #(
    parameter  int BYTES  = 12,
    localparam int DATA_W = 8 * BYTES
) (
    input logic [DATA_W-1:0] i_data,
    output logic [mbst_pkg::CRC_W-1:0] o_crc
);

  // reflected CRC-32, bytes in ascending order, each byte from bit 0
  localparam logic [31:0] POLYNOMIAL = 32'hEDB8_8320;

  function automatic logic [31:0] serial_crc(input logic [DATA_W-1:0] data,
                                             input logic [31:0] seed);
    logic [31:0] crc;
    crc = seed;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      crc = (crc >> 1) ^ (POLYNOMIAL & {32{crc[0] ^ data[bit_index]}});
    end
    return crc;
  endfunction

  function automatic logic [31:0][DATA_W-1:0] data_masks();
    logic [31:0][DATA_W-1:0] masks;
    logic [31:0] column;
    masks = '0;
    for (int bit_index = 0; bit_index < DATA_W; bit_index++) begin
      column = serial_crc(DATA_W'(1) << bit_index, '0);
      for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
        masks[crc_bit][bit_index] = column[crc_bit];
      end
    end
    return masks;
  endfunction

  // The bit-serial loop maps to a chain of 96 XOR stages. The CRC is affine
  // in the data, so each bit is built instead as the parity of a fixed set of
  // data bits, which synthesis turns into a balanced tree.
  localparam logic [31:0][DATA_W-1:0] MASKS = data_masks();
  localparam logic [31:0] OFFSET = ~serial_crc('0, '1);

  always_comb begin
    for (int crc_bit = 0; crc_bit < 32; crc_bit++) begin
      o_crc[crc_bit] = OFFSET[crc_bit] ^ (^(i_data & MASKS[crc_bit]));
    end
  end

endmodule
