// Single-port RAM checker

module tk_ram_sp_chk #(
    parameter DEPTH = 64,
    parameter WIDTH = 64
) (
    input clk,
    input en_i,
    input we_i,
    input [$clog2(DEPTH)-1:0] addr_i,
    input [WIDTH-1:0] wdata_i,
    input [WIDTH-1:0] rdata_o
);

  // Skip the first edge after power-up: the wrapper has no reset, and its user's
  // registers are only reset by that edge.
  logic armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Give a known command and address on every access
  a_known :
  assert property (@(posedge clk) disable iff (!armed) en_i |-> !$isunknown({we_i, addr_i}))
  else $error("%m: unknown we_i or addr_i on an access");

  a_range :
  assert property (@(posedge clk) disable iff (!armed) en_i |-> int'(addr_i) < DEPTH)
  else $error("%m: addr_i past DEPTH");

  // Return the written word next cycle
  a_write_through :
  assert property (@(posedge clk) disable iff (!armed) en_i && we_i |=> rdata_o === $past(wdata_i))
  else $error("%m: rdata_o is not the word written");

  // Hold the read word while disabled
  a_hold :
  assert property (@(posedge clk) disable iff (!armed) en_i === 1'b0 |=> rdata_o === $past(rdata_o))
  else $error("%m: rdata_o changed while disabled");

endmodule

bind tk_ram_sp tk_ram_sp_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tk_ram_sp_chk (
    .clk(clk),
    .en_i(en_i),
    .we_i(we_i),
    .addr_i(addr_i),
    .wdata_i(wdata_i),
    .rdata_o(rdata_o)
);
