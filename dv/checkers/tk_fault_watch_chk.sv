// Watchdog checker

`include "tk_defs.vh"

module tk_fault_watch_chk (
    input clk,
    input rst_n,
    input heartbeat_i,
    input [`TK_WD_TIMEOUT_W-1:0] cfg_timeout_i,
    input [1:0] mode,
    input unit_rst_o,
    input unit_settle_o
);

  // Check only after two reset cycles in a row. The voted reset synchronizer
  // starts from random flops, so a single low sample at power-up is no reset.
  logic reset_seen = 1'b0;
  logic reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= !rst_n;
    if (!rst_n && reset_last) reset_seen <= 1'b1;
  end
  wire live = rst_n && reset_seen;

  // Count silent running cycles, and reset and settle lengths
  int silent;
  int rst_len;
  int settle_len;
  always @(posedge clk) begin
    if (!rst_n || mode != 2'd0 || heartbeat_i) silent <= 0;
    else silent <= silent + 1;
    if (!rst_n || !unit_rst_o) rst_len <= 0;
    else rst_len <= rst_len + 1;
    if (!rst_n || !unit_settle_o) settle_len <= 0;
    else settle_len <= settle_len + 1;
  end

  a_mode_legal :
  assert property (@(posedge clk) live |-> mode != 2'd3)
  else $error("%m: illegal watch state");
  a_reset_in_settle :
  assert property (@(posedge clk) live && unit_rst_o |-> unit_settle_o)
  else $error("%m: local reset outside its settle time");

  // Reset a unit after the first silent cycle whose count reaches the timeout held in
  // that cycle, and never otherwise. A timeout of 0 acts as 1.
  wire due = mode == 2'd0 && !heartbeat_i && silent + 1 >= int'(cfg_timeout_i);

  a_progress :
  assert property (@(posedge clk) live && due |=> unit_rst_o)
  else $error("%m: unit silent for its timeout without a reset");
  a_no_early_reset :
  assert property (@(posedge clk) live && mode == 2'd0 && !due |=> !unit_rst_o)
  else $error("%m: local reset before the timeout");

  // Hold the reset 16 cycles and the settle 128 more
  a_reset_length :
  assert property (@(posedge clk) live |-> rst_len <= `TK_LOCAL_RST_CYCLES)
  else $error("%m: local reset longer than 16 cycles");
  a_reset_full :
  assert property (@(posedge clk) live && $fell(unit_rst_o) |-> rst_len == `TK_LOCAL_RST_CYCLES)
  else $error("%m: local reset shorter than 16 cycles");
  a_settle_length :
  assert property (@(posedge clk) live && $fell(
      unit_settle_o
  ) |-> $past(
      settle_len
  ) == `TK_LOCAL_RST_CYCLES + `TK_SETTLE - 1)
  else $error("%m: settle is not 128 cycles after the reset");

endmodule

bind tk_fault_watch tk_fault_watch_chk u_tk_fault_watch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .heartbeat_i  (heartbeat_i),
    .cfg_timeout_i(cfg_timeout_i),
    .mode         (mode),
    .unit_rst_o   (unit_rst_o),
    .unit_settle_o(unit_settle_o)
);
