// Tiaki-TRG triplicated wrapping counter

module tk_counters_count #(
    parameter WIDTH = 32,
    parameter INC_W = 1
) (
    input clk,
    input rst_n,
    input [INC_W-1:0] inc_i,
    output [WIDTH-1:0] count_o,
    output mismatch_o
);

  // Counters up to this width add in one carry chain
  localparam LOW_W = 16;
  localparam HIGH_W = WIDTH - LOW_W;
  localparam PART_W = HIGH_W / 2;

  wire [WIDTH-1:0] count_next;
  wire count_mismatch;
  wire [1:0] up_mismatch;

  generate
    if (WIDTH <= LOW_W) begin : g_whole
      assign count_next = count_o + {{(WIDTH - INC_W) {1'b0}}, inc_i};
      assign up_mismatch = 2'b00;
    end else begin : g_split
      if (INC_W > LOW_W - 3) begin : g_bad_width
        $error("tk_counters_count needs INC_W up to 13 above 16 bits");
      end

      // Add the increment into the low part
      wire [LOW_W:0] low_sum = {1'b0, count_o[LOW_W-1:0]} + {{(LOW_W + 1 - INC_W) {1'b0}}, inc_i};
      wire carry = low_sum[LOW_W];

      // Take the high part plus one from registers, because one carry chain over
      // the whole counter misses the clock. The sum is built over two cycles with
      // a registered carry between its halves, from the count alone, so it lags a
      // change of the high part by two cycles. That is safe because the low part
      // needs more than three cycles to carry again (INC_W <= 13).
      wire [HIGH_W-1:0] high = count_o[WIDTH-1:LOW_W];
      wire [PART_W:0] part_up;
      wire [HIGH_W-1:0] high_up;
      wire [HIGH_W-PART_W-1:0] upper_carry = {{(HIGH_W - PART_W - 1) {1'b0}}, part_up[PART_W]};

      assign count_next = {carry ? high_up : high, low_sum[LOW_W-1:0]};

      tk_tmr_reg #(
          .WIDTH      (PART_W + 1),
          .RESET_VALUE({{PART_W{1'b0}}, 1'b1})
      ) u_part_up (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (1'b1),
          .d_i       ({1'b0, high[PART_W-1:0]} + 1'b1),
          .q_o       (part_up),
          .mismatch_o(up_mismatch[0])
      );

      tk_tmr_reg #(
          .WIDTH      (HIGH_W),
          .RESET_VALUE({{(HIGH_W - 1) {1'b0}}, 1'b1})
      ) u_high_up (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (1'b1),
          .d_i       ({high[HIGH_W-1:PART_W] + upper_carry, part_up[PART_W-1:0]}),
          .q_o       (high_up),
          .mismatch_o(up_mismatch[1])
      );
    end
  endgenerate

  tk_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (count_next),
      .q_o       (count_o),
      .mismatch_o(count_mismatch)
  );

  assign mismatch_o = count_mismatch | (|up_mismatch);

endmodule
