// Layer-1 array and weight port checkers

`include "tk_defs.vh"

module tk_neuron_l1_chk #(
    parameter N_L1 = 128
) (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input l1_valid_o,
    input [N_L1-1:0] l1_spikes_o,
    input [`TK_NNF_W-1:0] l1_flags_o,
    input ecc_fault_o,
    input [`TK_SMALL_CNT_W-1:0] new_mark_inc_reg,
    input in_step
);

  localparam [`TK_TICK_W-1:0] PHASE_L1 = 6;

  // Phase checks hold only while the tick sequencer is in step with the time base
  reg [1:0] step_hist;
  always @(posedge clk) step_hist <= {step_hist[0], in_step};
  wire steady = in_step && (&step_hist);

  // Handover at 16k + 38, once a tick
  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      l1_valid_o |-> timebase_i[`TK_TICK_W-1:0] == PHASE_L1);
  a_valid_every_tick :
  assert property (@(posedge clk) disable iff (!rst_n || !steady) $past(
      rst_n
  ) && timebase_i >= `TK_TIMEBASE_W'(38) && timebase_i[`TK_TICK_W-1:0] == PHASE_L1 |-> l1_valid_o);

  // Held ticks carry no spikes
  a_held_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_valid_o && l1_flags_o[`TK_NNF_HELD] |-> l1_spikes_o == {N_L1{1'b0}});

  // Uncorrectable rows make the tick invalid too
  a_uncorr_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_valid_o && l1_flags_o[`TK_NNF_UNCORR] |-> l1_flags_o[`TK_NNF_INVALID]);

  // A fault pulse goes with each newly marked row
  a_fault_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_fault_o == (new_mark_inc_reg != {`TK_SMALL_CNT_W{1'b0}}));

endmodule

/* verilator lint_off DECLFILENAME */  // the weight port checker serves both layers from this file
module tk_weight_port_chk #(
    parameter LAYER = 0
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input wt_req_i,
    input [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_i,
    input wt_ack_o,
    input wt_err_o,
    input host_go_o,
    input held_reg,
    input [2:0] state_reg
);

  // Legal states only
  a_state_legal :
  assert property (@(posedge clk) disable iff (!rst_n) state_reg <= 3'd5);

  // One-cycle acknowledge of a held request to this layer
  a_ack_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) wt_ack_o |=> !wt_ack_o);
  a_ack_requested :
  assert property (@(posedge clk) disable iff (!rst_n || local_rst_i)
      wt_ack_o |-> wt_req_i && wt_addr_i[`TK_WADDR_IDX_W+`TK_WADDR_ROW_W] == LAYER[0]);
  a_err_with_ack :
  assert property (@(posedge clk) disable iff (!rst_n) wt_err_o |-> wt_ack_o);

  // Writes only when accepted under hold
  a_write_held :
  assert property (@(posedge clk) disable iff (!rst_n) host_go_o |-> held_reg);
  a_write_acked :
  assert property (@(posedge clk) disable iff (!rst_n || local_rst_i) host_go_o |=> wt_ack_o && !wt_err_o);

endmodule

bind tk_neuron_l1 tk_neuron_l1_chk #(
    .N_L1(N_CORES * N_NPC)
) u_tk_neuron_l1_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .timebase_i      (timebase_i),
    .l1_valid_o      (l1_valid_o),
    .l1_spikes_o     (l1_spikes_o),
    .l1_flags_o      (l1_flags_o),
    .ecc_fault_o     (ecc_fault_o),
    .new_mark_inc_reg(new_mark_inc_reg),
    .in_step         (in_step)
);

bind tk_weight_port tk_weight_port_chk #(
    .LAYER(LAYER)
) u_tk_weight_port_chk (
    .clk        (clk),
    .rst_n      (rst_n),
    .local_rst_i(local_rst_i),
    .wt_req_i   (wt_req_i),
    .wt_addr_i  (wt_addr_i),
    .wt_ack_o   (wt_ack_o),
    .wt_err_o   (wt_err_o),
    .host_go_o  (host_go_o),
    .held_reg   (held_reg),
    .state_reg  (state_reg)
);
