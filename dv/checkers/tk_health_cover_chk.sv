// Health monitor cover points

`include "tk_defs.vh"

module tk_health_cover_chk (
    input                  clk,
    input                  rst_n,
    input                  class_valid,
    input                  class_enable,
    input [`TK_RATE_W-1:0] class_count,
    input [`TK_RATE_W-1:0] hot_on
);

  c_rate_at_hot_on :
  cover property (@(posedge clk) disable iff (!rst_n)
      class_valid && class_enable && class_count == hot_on);

endmodule

bind tk_health_mon tk_health_cover_chk u_health_cover_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .class_valid (class_valid_reg),
    .class_enable(class_enable_reg),
    .class_count (class_count_reg),
    .hot_on      (cfg_hot_on_i)
);
