// Two-flop synchronizer

module tk_sync_2ff #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] async_i,
    output [WIDTH-1:0] sync_o
);

  (* async_reg = "true" *)
  reg [WIDTH-1:0] meta_reg;
  (* async_reg = "true" *)
  reg [WIDTH-1:0] sync_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      meta_reg <= RESET_VALUE;
      sync_reg <= RESET_VALUE;
    end else begin
      meta_reg <= async_i;
      sync_reg <= meta_reg;
    end
  end

  assign sync_o = sync_reg;

endmodule
