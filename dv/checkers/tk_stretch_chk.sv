// Stretch window checker

`include "tk_defs.vh"

module tk_stretch_chk #(
    parameter WIDTH = 1
) (
    input             clk,
    input             rst_n,
    input             clear_i,
    input [WIDTH-1:0] data_i,
    input [WIDTH-1:0] data_o
);

  // Every delayed hit shows in the next cycle, and a clear empties the stretcher
  a_follow :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && !clear_i |=> (data_o & $past(
      data_i
  )) == $past(
      data_i
  ));
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n) rst_n && clear_i |=> data_o == '0);

endmodule

bind tk_stretch tk_stretch_chk #(
    .WIDTH(WIDTH)
) u_stretch_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .clear_i(clear_i),
    .data_i (data_i),
    .data_o (data_o)
);
