// SEC-DED decoder

module tk_secded_dec #(
    parameter DATA_W = 56
) (
    input [DATA_W+tk_secded_chk_w(DATA_W)-1:0] code_i,
    output [DATA_W-1:0] data_o,
    output single_err_o,
    output double_err_o
);

  `include "tk_secded_width.vh"

  localparam CHK_W = tk_secded_chk_w(DATA_W);
  localparam HAM_W = CHK_W - 1;
  localparam LAST_POSITION = DATA_W + HAM_W;

  // Return the Hamming position of data bit index, skipping powers of two
  function [31:0] data_position(input integer index);
    reg [31:0] position;
    reg [31:0] power;
    begin
      data_position = 32'd0;
      if (index >= 0 && index < 256) begin
        // Step past one power of two for every one at or below the position
        position = $unsigned(index + 3);
        for (power = 32'd4; power <= position; power = power << 1) begin
          position = position + 32'd1;
        end

        // Keep positions below 256
        if (position < 32'd256) begin
          data_position = position;
        end
      end
    end
  endfunction

  // Return the data bits that one check bit covers
  function [DATA_W-1:0] check_mask(input integer check_index);
    integer index;
    begin
      check_mask = {DATA_W{1'b0}};
      for (index = 0; index < DATA_W; index = index + 1) begin
        check_mask[index] = ((data_position(index) >> check_index) & 32'd1) != 32'd0;
      end
    end
  endfunction

  wire [DATA_W-1:0] data_received;
  wire [HAM_W-1:0] check_received;
  wire [HAM_W-1:0] syndrome;
  wire parity_error;
  wire syndrome_zero;
  wire syndrome_valid;
  wire [DATA_W-1:0] flip;

  assign data_received  = code_i[DATA_W-1:0];
  assign check_received = code_i[DATA_W+HAM_W-1:DATA_W];

  // Form the syndrome and the overall parity
  genvar i;
  generate
    for (i = 0; i < HAM_W; i = i + 1) begin : g_syndrome
      localparam [DATA_W-1:0] MASK = check_mask(i);
      assign syndrome[i] = check_received[i] ^ (^(data_received & MASK));
    end
  endgenerate

  assign parity_error  = ^code_i;
  assign syndrome_zero = ~|syndrome;

  // Treat a syndrome past the last position as uncorrectable, since only three or more flips make it
  generate
    if (LAST_POSITION < (1 << HAM_W) - 1) begin : g_short
      assign syndrome_valid = syndrome <= LAST_POSITION[HAM_W-1:0];
    end else begin : g_full
      assign syndrome_valid = 1'b1;
    end
  endgenerate

  // Flip the data bit that the syndrome names
  generate
    for (i = 0; i < DATA_W; i = i + 1) begin : g_flip
      localparam integer POSITION = data_position(i);
      assign flip[i] = syndrome == POSITION[HAM_W-1:0];
    end
  endgenerate

  assign data_o = data_received ^ flip;
  assign single_err_o = parity_error & syndrome_valid;
  assign double_err_o = (~parity_error & ~syndrome_zero) | (parity_error & ~syndrome_valid);

endmodule
