// Layer-1 core, weight bank and membrane update checkers

`include "tk_defs.vh"

module tk_neuron_core_chk (
    input clk,
    input rst_n,
    input [`TK_TICK_W-1:0] phase_i,
    input uncorr_o,
    input invalid_o,
    input [2:0] corrected_o,
    input [2:0] new_mark_o,
    input init_i,
    input local_rst_i,
    input [`TK_MEMBRANE_W-1:0] cfg_threshold_i,
    input [`TK_MEMBRANE_W-1:0] threshold_reg
);

  // The phase advances by one every cycle, except where a local reset reloads it
  a_phase_step :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      local_rst_i
  ) |-> phase_i == $past(
      phase_i
  ) + 1'b1);

  // The voted threshold follows the configuration one cycle late
  a_threshold_follows :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) |-> threshold_reg == $past(
      cfg_threshold_i
  ));

  // An uncorrectable row marks the core at once
  a_uncorr_marks :
  assert property (@(posedge clk) disable iff (!rst_n) uncorr_o && !init_i |=> invalid_o);

  // Event counts within the bank count
  a_counts :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrected_o <= `TK_L1_MACROS && new_mark_o <= `TK_L1_MACROS);

endmodule

/* verilator lint_off DECLFILENAME */  // bank and update checkers share the core checker file
module tk_neuron_bank_chk (
    input clk,
    input rst_n,
    input local_rst_i,
    input init_i,
    input host_go_i,
    input scrub_valid_reg,
    input scrub_hit,
    input scrub_load,
    input single_reg,
    input double_reg,
    input new_mark_reg,
    input corrected_reg
);

  // Zero sweep and host writes never meet
  a_host_not_init :
  assert property (@(posedge clk) disable iff (!rst_n) !(host_go_i && init_i));

  // A held correction is written back within one tick
  reg [4:0] scrub_age;

  always @(posedge clk) begin
    if (!rst_n || !scrub_valid_reg || scrub_hit) begin
      scrub_age <= 5'd0;
    end else begin
      scrub_age <= scrub_age + 1'b1;
    end
  end

  a_scrub_in_tick :
  assert property (@(posedge clk) disable iff (!rst_n || local_rst_i) scrub_age < `TK_TICK);

  // Only correctable rows are written back
  a_scrub_correctable :
  assert property (@(posedge clk) disable iff (!rst_n) scrub_load |-> single_reg && !double_reg);

  // A correction counts only in the cycle after its row is written back
  a_corrected_at_write :
  assert property (@(posedge clk) disable iff (!rst_n)
      corrected_reg |-> $past(scrub_hit && !init_i && !host_go_i));

  // A new mark comes only from an uncorrectable read
  a_mark_uncorrectable :
  assert property (@(posedge clk) disable iff (!rst_n) new_mark_reg |-> $past(double_reg));

endmodule

module tk_neuron_update_chk (
    input clk,
    input rst_n,
    input clear_i,
    input update_i,
    input held_i,
    input spike_reg,
    input [`TK_MEMBRANE_W-1:0] membrane_reg,
    input [`TK_REFR_W-1:0] refr_reg
);

  // Cleared and held neurons restart from zero
  a_clear :
  assert property (@(posedge clk) disable iff (!rst_n)
      clear_i |=> membrane_reg == {`TK_MEMBRANE_W{1'b0}} && refr_reg == {`TK_REFR_W{1'b0}});
  a_held :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_i && held_i |=> !spike_reg && membrane_reg == {`TK_MEMBRANE_W{1'b0}});

  // Hold the voted membrane and count between updates
  a_state_hold :
  assert property (@(posedge clk) disable iff (!rst_n)
      $past(rst_n) && !$past(update_i) && !$past(clear_i) |->
      membrane_reg == $past(membrane_reg) && refr_reg == $past(refr_reg));

  // No spike while refractory
  a_refractory :
  assert property (@(posedge clk) disable iff (!rst_n)
      update_i && refr_reg != {`TK_REFR_W{1'b0}} |=> !spike_reg);

  // Spikes change only at the update
  a_spike_stable :
  assert property (@(posedge clk) disable iff (!rst_n) $past(
      rst_n
  ) && !$past(
      update_i
  ) |-> spike_reg == $past(
      spike_reg
  ));

endmodule

bind tk_neuron_core tk_neuron_core_chk u_tk_neuron_core_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .phase_i        (phase),
    .uncorr_o       (uncorr_o),
    .invalid_o      (invalid_o),
    .corrected_o    (corrected_o),
    .new_mark_o     (new_mark_o),
    .init_i         (init_i),
    .local_rst_i    (local_rst_i),
    .cfg_threshold_i(cfg_threshold_i),
    .threshold_reg  (threshold_reg)
);

bind tk_neuron_bank tk_neuron_bank_chk u_tk_neuron_bank_chk (
    .clk            (clk),
    .rst_n          (rst_n),
    .local_rst_i    (local_rst_i),
    .init_i         (init_i),
    .host_go_i      (host_go_i),
    .scrub_valid_reg(scrub_valid_reg),
    .scrub_hit      (scrub_hit),
    .scrub_load     (scrub_load),
    .single_reg     (single_reg),
    .double_reg     (double_reg),
    .new_mark_reg   (new_mark_reg),
    .corrected_reg  (corrected_reg)
);

bind tk_neuron_update tk_neuron_update_chk u_tk_neuron_update_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .clear_i     (clear_i),
    .update_i    (update_i),
    .held_i      (held_i),
    .spike_reg   (spike_reg),
    .membrane_reg(membrane_reg),
    .refr_reg    (refr_reg)
);
