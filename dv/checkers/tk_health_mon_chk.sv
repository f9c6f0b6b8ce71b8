// Health monitor checker

`include "tk_defs.vh"

module tk_health_mon_chk #(
    parameter N_RO = 192
) (
    input clk,
    input rst_n,
    input local_rst_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the sweep phase is the time base modulo 256
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input [N_RO*`TK_OVR_W-1:0] cfg_override_i,
    input mask_apply_i,
    input mask_request_o,
    input [N_RO-1:0] ro_mask_o,
    input [N_RO-1:0] automask_o,
    input [N_RO-1:0] staged_reg,
    input rate_rd_req_i,
    input rate_rd_ack_o,
    input sweep_slot,
    input hm_issue,
    input sweep_end,
    input [7:0] phase_reg,
    input class_valid_reg,
    input [7:0] class_idx_reg,
    input [`TK_OVR_W-1:0] class_override_reg,
    input masklog_pop_i,
    input masklog_valid_o,
    input [5:0] masklog_level_o,
    input heartbeat_o,
    input sweep_in_step
);

  reg past_valid;
  initial past_valid = 1'b0;
  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  // Decode the overrides
  logic [N_RO-1:0] force_on;
  logic [N_RO-1:0] force_off;
  logic [N_RO-1:0] auto_ovr;
  always_comb begin
    for (int r = 0; r < N_RO; r++) begin
      force_on[r]  = cfg_override_i[2*r+:2] == `TK_OVR_FORCE_ON;
      force_off[r] = cfg_override_i[2*r+:2] == `TK_OVR_FORCE_OFF;
      auto_ovr[r]  = cfg_override_i[2*r+:2] == `TK_OVR_AUTO;
    end
  end

  // Never mask a FORCE_ON readout, and mask exactly as the override rule says
  a_force_on_unmasked :
  assert property (@(posedge clk) rst_n |-> (ro_mask_o & force_on) == '0)
  else $error("%m: a FORCE_ON readout is masked");
  a_mask_rule :
  assert property (@(posedge clk) rst_n |-> ro_mask_o == (force_off | (auto_ovr & automask_o)))
  else $error("%m: effective mask does not follow the override rule");

  // Set a staged bit only from a visit of an AUTO readout
  a_staged_rise :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && (staged_reg & ~$past(
      staged_reg
  )) != '0 |-> $past(
      class_valid_reg
  ) && $past(
      class_override_reg
  ) == `TK_OVR_AUTO)
  else $error("%m: staged bit set without a visit of an AUTO readout");

  // Change the active auto-mask only in a commit
  a_automask_apply :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && !$past(
      mask_apply_i
  ) |-> automask_o == $past(
      automask_o
  ))
  else $error("%m: active auto-mask changed without mask_apply_i");
  a_request_drop :
  assert property (@(posedge clk) rst_n && mask_apply_i && !sweep_end |=> !mask_request_o)
  else $error("%m: mask request still high after the apply");

  // Acknowledge only a held request, one pulse each
  a_ack_held :
  assert property (@(posedge clk) rst_n && rate_rd_ack_o |-> rate_rd_req_i)
  else $error("%m: rate_rd_ack_o without a request");
  a_ack_pulse :
  assert property (@(posedge clk) rst_n && rate_rd_ack_o |=> !rate_rd_ack_o)
  else $error("%m: rate_rd_ack_o longer than one cycle");

  // Bound the wait of a register read. It starts with the request, or at cycle s + 259 of a
  // monitor reset that ends at s, and covers the sweep slots and a visit of the readout in
  // flight (three cycles) before the issue, and the three cycles from the issue to the ack.
  localparam int INIT_WAIT = 259;
  localparam int READ_WAIT_MAX = N_RO + 6;

  int init_age;
  int read_wait;
  always @(posedge clk) begin
    if (!rst_n || local_rst_i) init_age <= 0;
    else if (init_age < INIT_WAIT) init_age <= init_age + 1;
    if (!rst_n || local_rst_i || !rate_rd_req_i || rate_rd_ack_o) read_wait <= 0;
    else if (init_age >= INIT_WAIT) read_wait <= read_wait + 1;
  end
  a_read_wait :
  assert property (@(posedge clk) rst_n && !local_rst_i && rate_rd_req_i |-> read_wait <= READ_WAIT_MAX)
  else $error("%m: register read not acknowledged within %0d cycles", READ_WAIT_MAX);
  a_read_after_reset :
  assert property (@(posedge clk) rst_n && hm_issue |-> init_age >= INIT_WAIT)
  else $error("%m: register read issued before cycle s + %0d of a monitor reset", INIT_WAIT);

  // Keep register reads out of the sweep slots
  a_read_slot :
  assert property (@(posedge clk) rst_n |-> !(sweep_slot && hm_issue))
  else $error("%m: register read issued in a sweep slot");
  a_visit_range :
  assert property (@(posedge clk) rst_n && class_valid_reg |-> int'(class_idx_reg) < N_RO)
  else $error("%m: visit of a readout that does not exist");

  // Follow the time base while the sweep is in step
  a_phase :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && rst_n && $past(
      sweep_in_step
  ) |-> phase_reg == timebase_i[7:0])
  else $error("%m: sweep phase differs from the time base");

  a_log_flags :
  assert property (@(posedge clk) rst_n && !local_rst_i |-> masklog_valid_o == (masklog_level_o != 0))
  else $error("%m: masklog_valid_o disagrees with the level");

  // Keep the staged mask and every unread log entry through a local reset
  a_reset_keeps_staged :
  assert property (@(posedge clk) rst_n && local_rst_i |=> staged_reg == $past(staged_reg))
  else $error("%m: a local reset changed a staged bit");

  a_reset_keeps_log :
  assert property (@(posedge clk) rst_n && local_rst_i && !masklog_pop_i |=> masklog_level_o >= $past(
      masklog_level_o
  ))
  else $error("%m: a local reset lost mask-log entries");

  // Beat at least every 64 cycles outside reset while the sweep is in step
  int beat_gap;
  always @(posedge clk) begin
    if (!rst_n || local_rst_i || heartbeat_o || !sweep_in_step) beat_gap <= 0;
    else beat_gap <= beat_gap + 1;
  end
  a_heartbeat :
  assert property (@(posedge clk) rst_n |-> beat_gap <= 64)
  else $error("%m: no heartbeat for 64 cycles");

  // Never beat with the sweep out of step
  a_no_beat_out_of_step :
  assert property (@(posedge clk) disable iff (!rst_n) !sweep_in_step |=> !heartbeat_o)
  else $error("%m: heartbeat with the sweep out of step");

endmodule

bind tk_health_mon tk_health_mon_chk #(
    .N_RO(2 * N_TILES)
) u_tk_health_mon_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .local_rst_i       (local_rst_i),
    .timebase_i        (timebase_i),
    .cfg_override_i    (cfg_override_i),
    .mask_apply_i      (mask_apply_i),
    .mask_request_o    (mask_request_o),
    .ro_mask_o         (ro_mask_o),
    .automask_o        (automask_o),
    .staged_reg        (staged_reg),
    .rate_rd_req_i     (rate_rd_req_i),
    .rate_rd_ack_o     (rate_rd_ack_o),
    .sweep_slot        (sweep_slot),
    .hm_issue          (hm_issue),
    .sweep_end         (sweep_end),
    .phase_reg         (sweep_phase),
    .class_valid_reg   (class_valid_reg),
    .class_idx_reg     (class_idx_reg),
    .class_override_reg(class_override_reg),
    .masklog_pop_i     (masklog_pop_i),
    .masklog_valid_o   (masklog_valid_o),
    .masklog_level_o   (masklog_level_o),
    .heartbeat_o       (heartbeat_o),
    .sweep_in_step     (sweep_in_step)
);
