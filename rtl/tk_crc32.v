// Tiaki-TRG CRC-32 word step

module tk_crc32 (
    input  [31:0] crc_i,
    input  [31:0] data_i,
    output [31:0] crc_o
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Shift a word in least significant bit first, as the reflected CRC-32 does.
  // With a word as wide as the CRC, the data only adds to the CRC before the
  // shifts, so the step is a fixed matrix applied to crc_i ^ data_i.
  function [31:0] shift_word;
    input [31:0] value;
    integer bit_index;
    begin
      shift_word = value;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        shift_word = (shift_word >> 1) ^ (shift_word[0] ? POLY_REFLECTED : 32'h0000_0000);
      end
    end
  endfunction

  wire [31:0] sum = crc_i ^ data_i;

  // XOR into each output bit the input bits whose image reaches it
  genvar row;
  genvar node;

  generate
    for (row = 0; row < 32; row = row + 1) begin : g_row
      wire [31:0] taps;

      for (node = 0; node < 32; node = node + 1) begin : g_tap
        localparam [31:0] IMAGE = shift_word(32'h0000_0001 << node);
        assign taps[node] = IMAGE[row];
      end

      assign crc_o[row] = ^(sum & taps);
    end
  endgenerate

endmodule
