// SEC-DED encoder

module tk_secded_enc #(
    parameter DATA_W = 56
) (
    input [DATA_W-1:0] data_i,
    output [DATA_W+tk_secded_chk_w(DATA_W)-1:0] code_o
);

  `include "tk_secded_width.vh"

  localparam CHK_W = tk_secded_chk_w(DATA_W);
  localparam HAM_W = CHK_W - 1;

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

  // Return the data bits that the overall parity covers once ham_w check bits are folded in
  function [DATA_W-1:0] parity_mask(input integer ham_w);
    integer index;
    integer check_index;
    reg [31:0] position;
    reg [31:0] weight;
    begin
      parity_mask = {DATA_W{1'b0}};
      for (index = 0; index < DATA_W; index = index + 1) begin
        position = data_position(index);
        weight   = 32'd1;
        for (check_index = 0; check_index < ham_w; check_index = check_index + 1) begin
          weight = weight + ((position >> check_index) & 32'd1);
        end
        parity_mask[index] = weight[0];
      end
    end
  endfunction

  wire [CHK_W-1:0] check_bits;

  genvar i;
  generate
    for (i = 0; i < HAM_W; i = i + 1) begin : g_check
      localparam [DATA_W-1:0] MASK = check_mask(i);
      assign check_bits[i] = ^(data_i & MASK);
    end
  endgenerate

  // Compute the overall parity from the data alone to keep the tree shallow
  localparam [DATA_W-1:0] PARITY_MASK = parity_mask(HAM_W);
  assign check_bits[HAM_W] = ^(data_i & PARITY_MASK);

  assign code_o = {check_bits, data_i};

endmodule
