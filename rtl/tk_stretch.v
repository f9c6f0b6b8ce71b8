// Stretch window

`include "tk_defs.vh"

module tk_stretch #(
    parameter WIDTH = 1
) (
    input                  clk,
    input                  rst_n,
    input                  clear_i,
    input  [`TK_WIN_W-2:0] reload_i,
    input  [    WIDTH-1:0] data_i,
    output [    WIDTH-1:0] data_o
);

  localparam CNT_W = `TK_WIN_W - 1;

  // Count the cycles left after the next one, reloaded by every hit
  reg     [CNT_W-1:0] count_reg     [0:WIDTH-1];
  reg     [WIDTH-1:0] stretched_reg;
  integer             i;

  always @(posedge clk) begin
    if (!rst_n || clear_i) begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        count_reg[i] <= {CNT_W{1'b0}};
      end
      stretched_reg <= {WIDTH{1'b0}};
    end else begin
      for (i = 0; i < WIDTH; i = i + 1) begin
        if (data_i[i]) begin
          count_reg[i] <= reload_i;
        end else if (count_reg[i] != {CNT_W{1'b0}}) begin
          count_reg[i] <= count_reg[i] - 1'b1;
        end
        stretched_reg[i] <= data_i[i] | (count_reg[i] != {CNT_W{1'b0}});
      end
    end
  end

  assign data_o = stretched_reg;

endmodule
