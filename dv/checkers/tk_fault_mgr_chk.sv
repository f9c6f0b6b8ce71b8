// Fault manager checker

`include "tk_defs.vh"

module tk_fault_mgr_chk (
    input clk,
    input rst_n,
    input [`TK_N_UNITS-1:0] unit_rst_o,
    /* verilator lint_off UNUSEDSIGNAL */  // only the front-end settles feed the inhibit
    input [`TK_N_UNITS-1:0] unit_settle_o,
    /* verilator lint_on UNUSEDSIGNAL */
    input front_inhibit_o,
    input irq_enable_i,
    input fault_valid_o,
    input [5:0] fault_level_o,
    input fault_irq_o,
    input [`TK_SMALL_CNT_W-1:0] fault_overflow_o,
    input [`TK_SMALL_CNT_W-1:0] reset_count_o,
    input safe_request_o,
    input limit_hit,
    input cfg_ecc_fault_i,
    input cfg_crc_fault_i,
    input serve,
    input log_push,
    input log_full,
    input log_pop,
    input [`TK_N_UNITS+5:0] grant
);

  reg past_valid;
  initial past_valid = 1'b0;
  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  a_front_inhibit :
  assert property (@(posedge clk) rst_n |-> front_inhibit_o == (unit_settle_o[`TK_UNIT_COND] ||
      unit_settle_o[`TK_UNIT_LINK] || unit_settle_o[`TK_UNIT_COINC] || unit_settle_o[`TK_UNIT_TRIGGER]))
  else $error("%m: front_inhibit_o is not the OR of the front-end settles");
  a_irq :
  assert property (@(posedge clk) rst_n |-> fault_irq_o == (irq_enable_i && fault_valid_o))
  else $error("%m: fault_irq_o disagrees with IRQ_EN and the log");
  a_valid :
  assert property (@(posedge clk) rst_n |-> fault_valid_o == (fault_level_o != 0))
  else $error("%m: fault_valid_o disagrees with the level");

  // Serve one source per cycle, and push unless the log is full
  a_grant_onehot :
  assert property (@(posedge clk) rst_n |-> $onehot0(grant) && (serve == (grant != 0)))
  else $error("%m: more than one fault served");
  a_push :
  assert property (@(posedge clk) rst_n && serve |-> log_push == (!log_full || log_pop))
  else $error("%m: served fault neither logged nor dropped");

  // Counters only grow
  a_overflow_grows :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && rst_n |-> fault_overflow_o >= $past(
      fault_overflow_o
  ))
  else $error("%m: dropped count went down");
  a_resets_count :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && rst_n && $countones(
      unit_rst_o & ~$past(unit_rst_o)
  ) != 0 |-> reset_count_o != $past(
      reset_count_o
  ))
  else $error("%m: local reset not counted");

  // Request safe mode only for a reason
  a_safe_reason :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && rst_n && safe_request_o |-> $past(
      limit_hit || cfg_ecc_fault_i || cfg_crc_fault_i
  ))
  else $error("%m: safe request without a reason");

endmodule

bind tk_fault_mgr tk_fault_mgr_chk u_tk_fault_mgr_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .unit_rst_o      (unit_rst_o),
    .unit_settle_o   (unit_settle_o),
    .front_inhibit_o (front_inhibit_o),
    .irq_enable_i    (irq_enable_i),
    .fault_valid_o   (fault_valid_o),
    .fault_level_o   (fault_level_o),
    .fault_irq_o     (fault_irq_o),
    .fault_overflow_o(fault_overflow_o),
    .reset_count_o   (reset_count_o),
    .safe_request_o  (safe_request_o),
    .limit_hit       (limit_hit),
    .cfg_ecc_fault_i (cfg_ecc_fault_i),
    .cfg_crc_fault_i (cfg_crc_fault_i),
    .serve           (serve),
    .log_push        (u_log.do_push),
    .log_full        (log_full),
    .log_pop         (log_pop),
    .grant           (grant)
);
