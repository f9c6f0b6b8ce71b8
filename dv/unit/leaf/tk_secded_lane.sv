// SEC-DED test lane

module tk_secded_lane #(
    parameter DATA_W = 56,
    parameter EXPECTED_CHK_W = 7,
    parameter [31:0] SEED = 1,
    parameter SINGLE_WORDS = 64,
    parameter PAIR_WORDS = 4,
    parameter RANDOM_PAIRS = 4000
) (
    output reg done
);

  `include "tb_common.svh"
  `include "tk_secded_width.vh"

  localparam CHK_W = EXPECTED_CHK_W;
  localparam CODE_W = DATA_W + CHK_W;
  localparam HAM_W = CHK_W - 1;

  reg [DATA_W-1:0] data;
  wire [CODE_W-1:0] code;
  reg [CODE_W-1:0] received;
  wire [DATA_W-1:0] corrected;
  wire single_err;
  wire double_err;

  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(data),
      .code_o(code)
  );

  tk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i      (received),
      .data_o      (corrected),
      .single_err_o(single_err),
      .double_err_o(double_err)
  );

  // Encode as the reference does: Hamming positions from 1 with check bit i at 2**i,
  // data in the other positions in order, and an overall parity over all of them
  function [CODE_W-1:0] reference_code(input [DATA_W-1:0] value);
    reg [CHK_W-1:0] check;
    integer position;
    integer index;
    integer i;
    begin
      check = {CHK_W{1'b0}};
      index = 0;
      for (position = 1; index < DATA_W; position = position + 1) begin
        if ((position & (position - 1)) != 0) begin
          for (i = 0; i < HAM_W; i = i + 1) begin
            if (((position >> i) & 1) != 0) begin
              check[i] = check[i] ^ value[index];
            end
          end
          index = index + 1;
        end
      end
      check[HAM_W]   = ^{value, check[HAM_W-1:0]};
      reference_code = {check, value};
    end
  endfunction

  task automatic random_data(output [DATA_W-1:0] value);
    reg [1023:0] wide;
    begin
      draw_wide(wide);
      value = wide[DATA_W-1:0];
    end
  endtask

  // Encode a word and check the code against the reference
  task automatic encode(input [DATA_W-1:0] value);
    begin
      data = value;
      #1;
      if (code !== reference_code(value)) begin
        fail($sformatf(
             "W%0d: code %h for data %h, reference %h", DATA_W, code, value, reference_code(value)
             ));
      end
    end
  endtask

  // Decode a received word and check data and flags
  task automatic decode(input [CODE_W-1:0] word, input integer flips, input string what);
    begin
      received = word;
      #1;
      if (flips < 2 && corrected !== data) begin
        fail($sformatf("W%0d %0s: data %h, expected %h", DATA_W, what, corrected, data));
      end
      if (single_err !== (flips == 1) || double_err !== (flips == 2)) begin
        fail($sformatf(
             "W%0d %0s: flags single %b double %b for %0d flips",
             DATA_W,
             what,
             single_err,
             double_err,
             flips
             ));
      end
    end
  endtask

  integer word;
  integer first;
  integer second;
  integer singles;
  integer pairs;
  reg [DATA_W-1:0] value;
  reg [CODE_W-1:0] one_hot;

  initial begin
    done = 1'b0;
    seed_random(SEED);
    singles = 0;
    pairs   = 0;

    // Check the width function against the expected width
    if (tk_secded_chk_w(DATA_W) != EXPECTED_CHK_W) begin
      fail($sformatf(
           "W%0d: tk_secded_chk_w gives %0d, expected %0d",
           DATA_W,
           tk_secded_chk_w(
               DATA_W
           ),
           EXPECTED_CHK_W
           ));
    end

    // Flip every bit of random words, and of all zeros and all ones
    for (word = 0; word < SINGLE_WORDS; word = word + 1) begin
      if (word == 0) begin
        value = {DATA_W{1'b0}};
      end else if (word == 1) begin
        value = {DATA_W{1'b1}};
      end else begin
        random_data(value);
      end
      encode(value);
      decode(code, 0, "clean word");
      for (first = 0; first < CODE_W; first = first + 1) begin
        one_hot = {{(CODE_W - 1) {1'b0}}, 1'b1} << first;
        decode(code ^ one_hot, 1, $sformatf("bit %0d flipped", first));
        singles = singles + 1;
      end
    end

    // Flip every pair of bits of a few words
    for (word = 0; word < PAIR_WORDS; word = word + 1) begin
      random_data(value);
      encode(value);
      for (first = 0; first < CODE_W; first = first + 1) begin
        for (second = first + 1; second < CODE_W; second = second + 1) begin
          one_hot = ({{(CODE_W - 1) {1'b0}}, 1'b1} << first) | ({{(CODE_W - 1) {1'b0}}, 1'b1} << second);
          decode(code ^ one_hot, 2, $sformatf("bits %0d and %0d flipped", first, second));
          pairs = pairs + 1;
        end
      end
    end

    // Flip random pairs of bits of random words
    for (word = 0; word < RANDOM_PAIRS; word = word + 1) begin
      random_data(value);
      encode(value);
      draw_below(CODE_W, first);
      draw_below(CODE_W - 1, second);
      if (second >= first) begin
        second = second + 1;
      end
      one_hot = ({{(CODE_W - 1) {1'b0}}, 1'b1} << first) | ({{(CODE_W - 1) {1'b0}}, 1'b1} << second);
      decode(code ^ one_hot, 2, $sformatf("random bits %0d and %0d flipped", first, second));
      pairs = pairs + 1;
    end

    $display("  W%0d: %0d check bits, %0d single and %0d double errors", DATA_W, CHK_W, singles,
             pairs);
    done = 1'b1;
  end

endmodule
