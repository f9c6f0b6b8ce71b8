// Corrected upset counts

`include "tk_defs.vh"

module tk_upset_count #(
    parameter N_GROUPS  = `TK_N_GROUPS,
    parameter OWN_GROUP = `TK_GROUP_FAULT
) (
    input                                 clk,
    input                                 rst_n,
    input  [                N_GROUPS-1:0] mismatch_i,
    output [N_GROUPS*`TK_UPSET_CNT_W-1:0] count_o
);

  localparam CNT_W = `TK_UPSET_CNT_W;

  // Register the flags, with this block's own triplets in its group
  wire [  N_GROUPS:0] own_mismatch;
  wire [N_GROUPS-1:0] own_group = {{(N_GROUPS - 1) {1'b0}}, |own_mismatch} << OWN_GROUP;
  wire [N_GROUPS-1:0] seen;

  tk_tmr_reg #(
      .WIDTH(N_GROUPS)
  ) u_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mismatch_i | own_group),
      .q_o       (seen),
      .mismatch_o(own_mismatch[N_GROUPS])
  );

  // Count every cycle with a mismatch
  genvar g;
  generate
    for (g = 0; g < N_GROUPS; g = g + 1) begin : g_group
      tk_counters_count #(
          .WIDTH(CNT_W),
          .INC_W(1)
      ) u_count (
          .clk       (clk),
          .rst_n     (rst_n),
          .inc_i     (seen[g]),
          .count_o   (count_o[g*CNT_W+:CNT_W]),
          .mismatch_o(own_mismatch[g])
      );
    end
  endgenerate

endmodule
