// Voted two-flop synchronizer

module tk_sync_vote #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] async_i,
    output [WIDTH-1:0] sync_o
);

  localparam COPIES = 3;

  // Synchronize the input three times
  wire [WIDTH-1:0] copy_sync[0:COPIES-1];

  genvar c;
  generate
    for (c = 0; c < COPIES; c = c + 1) begin : g_copy
      tk_sync_2ff #(
          .WIDTH      (WIDTH),
          .RESET_VALUE(RESET_VALUE)
      ) u_sync (
          .clk    (clk),
          .rst_n  (rst_n),
          .async_i(async_i),
          .sync_o (copy_sync[c])
      );
    end
  endgenerate

  // Vote bitwise. The copies may resolve an input edge one cycle apart, which
  // is a legal disagreement, so no mismatch is reported.
  assign sync_o = (copy_sync[0] & copy_sync[1]) | (copy_sync[0] & copy_sync[2]) |
      (copy_sync[1] & copy_sync[2]);

endmodule
