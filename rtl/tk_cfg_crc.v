// CRC-32 word step

module tk_cfg_crc (
    input  [31:0] crc_i,
    input  [31:0] data_i,
    output [31:0] crc_o
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Shift the word in least significant bit first, as zlib takes its bytes
  reg [31:0] crc_next;
  reg feedback;
  integer bit_index;

  always @(*) begin
    crc_next = crc_i;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
      feedback = crc_next[0] ^ data_i[bit_index];
      crc_next = (crc_next >> 1) ^ (feedback ? POLY_REFLECTED : 32'd0);
    end
  end

  assign crc_o = crc_next;

endmodule
