// SEC-DED mask comparison pair

module tk_secded_mask_pair #(
    parameter DATA_W = 56
) (
    output reg done,
    output integer compared,
    output integer failures,
    output reg [8*96-1:0] first_failure
);

  `include "tk_secded_width.vh"

  localparam CHK_W = tk_secded_chk_w(DATA_W);
  localparam HAM_W = CHK_W - 1;
  localparam CODE_W = DATA_W + CHK_W;
  localparam POSITION_W = 32;

  reg [DATA_W-1:0] data;
  wire [CODE_W-1:0] code;
  wire [CODE_W-1:0] code_ref;

  wire [HAM_W*DATA_W-1:0] enc_masks;
  wire [HAM_W*DATA_W-1:0] enc_masks_ref;
  wire [HAM_W*DATA_W-1:0] dec_masks;
  wire [HAM_W*DATA_W-1:0] dec_masks_ref;
  wire [DATA_W*POSITION_W-1:0] positions;
  wire [DATA_W*POSITION_W-1:0] positions_ref;

  // Current and reference encoders and decoders
  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  tk_secded_enc_ref #(
      .DATA_W(DATA_W)
  ) u_enc_ref (
      .data_i(data),
      .code_o(code_ref)
  );

  tk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i(code),
      .data_o(),
      .single_err_o(),
      .double_err_o()
  );

  tk_secded_dec_ref #(
      .DATA_W(DATA_W)
  ) u_dec_ref (
      .code_i(code),
      .data_o(),
      .single_err_o(),
      .double_err_o()
  );

  // Gather the elaborated masks and flip positions
  genvar i;
  generate
    for (i = 0; i < HAM_W; i = i + 1) begin : g_check
      assign enc_masks[i*DATA_W+:DATA_W] = u_enc.g_check[i].MASK;
      assign enc_masks_ref[i*DATA_W+:DATA_W] = u_enc_ref.g_check[i].MASK;
      assign dec_masks[i*DATA_W+:DATA_W] = u_dec.g_syndrome[i].MASK;
      assign dec_masks_ref[i*DATA_W+:DATA_W] = u_dec_ref.g_syndrome[i].MASK;
    end
    for (i = 0; i < DATA_W; i = i + 1) begin : g_position
      assign positions[i*POSITION_W+:POSITION_W] = u_dec.g_flip[i].POSITION;
      assign positions_ref[i*POSITION_W+:POSITION_W] = u_dec_ref.g_flip[i].POSITION;
    end
  endgenerate

  // Count one bit comparison, keeping the first miss
  task compare_bit(input [8*32-1:0] what, input integer index, input integer bit_index, input value,
                   input value_ref);
    begin
      compared = compared + 1;
      if (value !== value_ref) begin
        if (failures == 0) begin
          $sformat(first_failure, "width %0d %0s %0d bit %0d: %b, reference %b", DATA_W, what,
                   index, bit_index, value, value_ref);
        end
        failures = failures + 1;
      end
    end
  endtask

  integer index;
  integer bit_index;
  reg [POSITION_W-1:0] position;
  reg [POSITION_W-1:0] position_ref;

  initial begin
    done = 1'b0;
    compared = 0;
    failures = 0;
    first_failure = "";
    data = {DATA_W{1'b0}};
    #1;

    // Compare the check and parity masks bit by bit
    for (index = 0; index < HAM_W; index = index + 1) begin
      for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
        compare_bit("encoder check mask", index, bit_index, enc_masks[index*DATA_W+bit_index],
                    enc_masks_ref[index*DATA_W+bit_index]);
        compare_bit("decoder check mask", index, bit_index, dec_masks[index*DATA_W+bit_index],
                    dec_masks_ref[index*DATA_W+bit_index]);
      end
    end
    for (bit_index = 0; bit_index < DATA_W; bit_index = bit_index + 1) begin
      compare_bit("parity mask", 0, bit_index, u_enc.PARITY_MASK[bit_index],
                  u_enc_ref.PARITY_MASK[bit_index]);
    end

    // Compare the flip positions of the decoder
    for (index = 0; index < DATA_W; index = index + 1) begin
      for (bit_index = 0; bit_index < POSITION_W; bit_index = bit_index + 1) begin
        compare_bit("flip position", index, bit_index, positions[index*POSITION_W+bit_index],
                    positions_ref[index*POSITION_W+bit_index]);
      end
    end

    // Compare the code words of every one-hot data word and of all ones
    for (index = 0; index <= DATA_W; index = index + 1) begin
      data = (index < DATA_W) ? ({{(DATA_W - 1) {1'b0}}, 1'b1} << index) : {DATA_W{1'b1}};
      #1;
      for (bit_index = 0; bit_index < CODE_W; bit_index = bit_index + 1) begin
        compare_bit("code word of data", index, bit_index, code[bit_index], code_ref[bit_index]);
      end
    end

    // Compare the position function over and past its range
    for (index = -4; index <= 300; index = index + 1) begin
      position = u_enc.data_position(index);
      position_ref = u_enc_ref.data_position(index);
      for (bit_index = 0; bit_index < POSITION_W; bit_index = bit_index + 1) begin
        compare_bit("encoder position of data", index, bit_index, position[bit_index],
                    position_ref[bit_index]);
      end
      position = u_dec.data_position(index);
      position_ref = u_dec_ref.data_position(index);
      for (bit_index = 0; bit_index < POSITION_W; bit_index = bit_index + 1) begin
        compare_bit("decoder position of data", index, bit_index, position[bit_index],
                    position_ref[bit_index]);
      end
    end

    done = 1'b1;
  end

endmodule
