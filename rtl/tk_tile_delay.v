// Tile delay line

`include "tk_defs.vh"

module tk_tile_delay #(
    parameter WIDTH = 2,
    parameter DEPTH = `TK_DELAY_MAX
) (
    input                    clk,
    input                    rst_n,
    input                    clear_i,
    input  [`TK_DELAY_W-1:0] delay_i,
    input  [      WIDTH-1:0] data_i,
    output [      WIDTH-1:0] data_o
);

  // Stage k holds the input of k + 1 cycles ago
  reg     [WIDTH-1:0] stage_reg[0:DEPTH-1];
  reg     [WIDTH-1:0] tap;
  integer             k;

  always @(posedge clk) begin
    if (!rst_n || clear_i) begin
      for (k = 0; k < DEPTH; k = k + 1) begin
        stage_reg[k] <= {WIDTH{1'b0}};
      end
    end else begin
      stage_reg[0] <= data_i;
      for (k = 1; k < DEPTH; k = k + 1) begin
        stage_reg[k] <= stage_reg[k-1];
      end
    end
  end

  // Select the tap as a flat AND-OR so that depth stays logarithmic
  always @* begin
    tap = {WIDTH{delay_i == {`TK_DELAY_W{1'b0}}}} & data_i;
    for (k = 1; k <= DEPTH; k = k + 1) begin
      tap = tap | ({WIDTH{delay_i == k[`TK_DELAY_W-1:0]}} & stage_reg[k-1]);
    end
  end

  assign data_o = tap;

endmodule
