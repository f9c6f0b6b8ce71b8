// Tiaki-TRG CRC-32 word step

module tk_crc32 (
    input [31:0] crc_i,
    input [31:0] data_i,
    output reg [31:0] crc_o
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  integer bit_index;

  // Shift the word in least significant bit first, as the reflected CRC-32 does
  always @(*) begin
    crc_o = crc_i;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      crc_o = (crc_o >> 1) ^ ((crc_o[0] ^ data_i[bit_index]) ? POLY_REFLECTED : 32'h0000_0000);
    end
  end

endmodule
