// Tower delay checker

`include "tk_defs.vh"

module tk_tower_delay_chk #(
    parameter DEPTH = 8
) (
    input                       clk,
    input                       rst_n,
    input                       clear_i,
    input                       push,
    input                       pop,
    input                       full,
    input                       empty,
    input [$clog2(DEPTH+1)-1:0] level
);

  // Check only after two reset cycles in a row. The reset synchronizers start
  // from random flops, so a single low sample at power-up is no reset.
  logic reset_seen = 1'b0;
  logic reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= !rst_n;
    if (!rst_n && reset_last) reset_seen <= 1'b1;
  end

  // Never lose a change of the tower state
  a_no_overflow :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || clear_i) push |-> !full || pop);
  a_pop_held :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || clear_i) pop |-> !empty);
  a_level :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) level <= DEPTH);

  // See how deep the queue gets
  c_half :
  cover property (@(posedge clk) level >= DEPTH / 2);

endmodule

bind tk_tower_delay tk_tower_delay_chk #(
    .DEPTH(DEPTH)
) u_tower_delay_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear_i(clear_i),
    .push   (push),
    .pop    (pop),
    .full   (full),
    .empty  (empty),
    .level  (level)
);
