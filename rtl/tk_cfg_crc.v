// CRC-32 word step

module tk_cfg_crc (
    input  [31:0] crc_i,
    input  [31:0] data_i,
    output [31:0] crc_o
);

  localparam [31:0] POLY_REFLECTED = 32'hEDB8_8320;

  // Taps of one output bit over {data, crc}, from the bit-serial form. The
  // serial loop written as logic synthesized to a deep chain of XOR gates,
  // so each bit is built as one balanced XOR of its taps instead.
  function automatic [63:0] crc_taps;
    input integer row;
    integer in_bit;
    integer bit_index;
    reg [31:0] state;
    reg [31:0] data;
    reg feedback;
    begin
      crc_taps = 64'd0;
      for (in_bit = 0; in_bit < 64; in_bit = in_bit + 1) begin
        state = (in_bit < 32) ? (32'd1 << in_bit) : 32'd0;
        data  = (in_bit < 32) ? 32'd0 : (32'd1 << (in_bit - 32));
        // Shift the word in least significant bit first, as zlib takes its bytes
        for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
          feedback = state[0] ^ data[bit_index];
          state = (state >> 1) ^ (feedback ? POLY_REFLECTED : 32'd0);
        end
        crc_taps[in_bit] = |(state & (32'd1 << row));
      end
    end
  endfunction

  genvar out_bit;
  generate
    for (out_bit = 0; out_bit < 32; out_bit = out_bit + 1) begin : g_bit
      localparam [63:0] TAPS = crc_taps(out_bit);
      assign crc_o[out_bit] = ^({data_i, crc_i} & TAPS);
    end
  endgenerate

endmodule
