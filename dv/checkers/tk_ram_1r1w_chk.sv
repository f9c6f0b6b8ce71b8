// Two-port RAM checker

module tk_ram_1r1w_chk #(
    parameter DEPTH = 256,
    parameter WIDTH = 32
) (
    input clk,
    input rst_n,
    input rd_en_i,
    input [$clog2(DEPTH)-1:0] rd_addr_i,
    input [WIDTH-1:0] rd_data_o,
    input wr_en_i,
    input [$clog2(DEPTH)-1:0] wr_addr_i,
    input mismatch_o
);

  // Skip the first edge after power-up: the data registers have no reset, and the
  // user's registers are only reset by that edge.
  logic armed = 1'b0;
  always @(posedge clk) armed <= 1'b1;

  // Give a known address on every access
  a_rd_known :
  assert property (@(posedge clk) disable iff (!armed) rd_en_i |-> !$isunknown(rd_addr_i))
  else $error("%m: unknown rd_addr_i on a read");

  a_wr_known :
  assert property (@(posedge clk) disable iff (!armed) wr_en_i |-> !$isunknown(wr_addr_i))
  else $error("%m: unknown wr_addr_i on a write");

  a_rd_range :
  assert property (@(posedge clk) disable iff (!armed) rd_en_i |-> int'(rd_addr_i) < DEPTH)
  else $error("%m: rd_addr_i past DEPTH");

  a_wr_range :
  assert property (@(posedge clk) disable iff (!armed) wr_en_i |-> int'(wr_addr_i) < DEPTH)
  else $error("%m: wr_addr_i past DEPTH");

  // Hold the read word while no read is made. A reset clears the bypass flag.
  a_hold :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) rd_en_i === 1'b0 |=> rd_data_o === $past(
      rd_data_o
  ))
  else $error("%m: rd_data_o changed without a read");

  // Give a known mismatch flag out of reset
  a_mismatch_known :
  assert property (@(posedge clk) disable iff (!armed || !rst_n) !$isunknown(mismatch_o))
  else $error("%m: unknown mismatch_o");

endmodule

bind tk_ram_1r1w tk_ram_1r1w_chk #(
    .DEPTH(DEPTH),
    .WIDTH(WIDTH)
) u_tk_ram_1r1w_chk (
    .clk(clk),
    .rst_n(rst_n),
    .rd_en_i(rd_en_i),
    .rd_addr_i(rd_addr_i),
    .rd_data_o(rd_data_o),
    .wr_en_i(wr_en_i),
    .wr_addr_i(wr_addr_i),
    .mismatch_o(mismatch_o)
);
