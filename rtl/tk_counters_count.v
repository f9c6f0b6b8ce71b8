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

  tk_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (count_o + {{(WIDTH - INC_W) {1'b0}}, inc_i}),
      .q_o       (count_o),
      .mismatch_o(mismatch_o)
  );

endmodule
