// Layer-2 checker

`include "tk_defs.vh"

module tk_neuron_l2_chk #(
    parameter N_OUT = 16
) (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input l1_valid_i,
    input nn_valid_o,
    input [N_OUT-1:0] nn_spikes_o,
    input [`TK_NNF_W-1:0] nn_flags_o,
    input ecc_fault_o,
    input [`TK_SMALL_CNT_W-1:0] new_mark_inc_reg,
    input [`TK_NNF_W-1:0] l1_flags_i
);

  localparam integer NN_PHASE = `TK_NN_DELAY % `TK_TICK;
  localparam [`TK_TICK_W-1:0] PHASE_NN = NN_PHASE[`TK_TICK_W-1:0];

  // Outputs of tick k at exactly 16k + 60, once a tick
  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      nn_valid_o |-> timebase_i[`TK_TICK_W-1:0] == PHASE_NN);
  a_valid_every_tick :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && timebase_i >= `TK_TIMEBASE_W'(`TK_NN_DELAY) &&
      timebase_i[`TK_TICK_W-1:0] == PHASE_NN |-> nn_valid_o);

  // Layer 1 hands over 22 cycles before the outputs leave, unless its tick is held
  a_handover_spacing :
  assert property (@(posedge clk) disable iff (!rst_n)
      l1_valid_i && !l1_flags_i[`TK_NNF_HELD] |-> timebase_i[`TK_TICK_W-1:0] == PHASE_NN - 4'd6);

  // Held ticks carry no spikes
  a_held_silent :
  assert property (@(posedge clk) disable iff (!rst_n)
      nn_valid_o && nn_flags_o[`TK_NNF_HELD] |-> nn_spikes_o == {N_OUT{1'b0}});
  a_uncorr_invalid :
  assert property (@(posedge clk) disable iff (!rst_n)
      nn_valid_o && nn_flags_o[`TK_NNF_UNCORR] |-> nn_flags_o[`TK_NNF_INVALID]);

  // A fault pulse goes with each newly marked row
  a_fault_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      ecc_fault_o == (new_mark_inc_reg != {`TK_SMALL_CNT_W{1'b0}}));

endmodule

bind tk_neuron_l2 tk_neuron_l2_chk #(
    .N_OUT(N_OUT)
) u_tk_neuron_l2_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .timebase_i      (timebase_i),
    .l1_valid_i      (l1_valid_i),
    .nn_valid_o      (nn_valid_o),
    .nn_spikes_o     (nn_spikes_o),
    .nn_flags_o      (nn_flags_o),
    .ecc_fault_o     (ecc_fault_o),
    .new_mark_inc_reg(new_mark_inc_reg),
    .l1_flags_i      (l1_flags_i)
);
