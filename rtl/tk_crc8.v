// CRC-8 over a byte string

`include "tk_defs.vh"

module tk_crc8 #(
    parameter N_BYTES = 6
) (
    input  [8*N_BYTES-1:0] data_i,
    output [          7:0] crc_o
);

  reg [7:0] crc_value;
  integer bit_index;

  // Shift the string in most significant bit first, initial value zero
  always @* begin
    crc_value = 8'h00;
    for (bit_index = 8 * N_BYTES - 1; bit_index >= 0; bit_index = bit_index - 1) begin
      crc_value = {crc_value[6:0], 1'b0} ^ ((crc_value[7] ^ data_i[bit_index]) ? `TK_CRC8_POLY : 8'h00);
    end
  end

  assign crc_o = crc_value;

endmodule
