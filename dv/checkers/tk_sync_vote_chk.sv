// Voted synchronizer checker

module tk_sync_vote_chk #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] async_i,
    input [WIDTH-1:0] sync_o
);

  // Start the checks that look one edge back after the first edge
  reg past_valid;

  initial past_valid = 1'b0;

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Hold the reset value after a reset edge
  a_reset :
  assert property (@(posedge clk) past_valid && !$past(rst_n) |-> sync_o === RESET_VALUE)
  else $error("%m: sync_o is not the reset value after reset");

  // Delay the input by exactly two edges, whatever one copy holds
  a_latency :
  assert property (@(posedge clk) past_valid && $past(
      past_valid
  ) && $past(
      rst_n
  ) && $past(
      rst_n, 2
  ) |-> sync_o === $past(
      async_i, 2
  ))
  else $error("%m: sync_o is not async_i of two edges before");

endmodule

bind tk_sync_vote tk_sync_vote_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tk_sync_vote_chk (
    .clk(clk),
    .rst_n(rst_n),
    .async_i(async_i),
    .sync_o(sync_o)
);
