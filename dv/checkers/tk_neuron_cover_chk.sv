// Neuron membrane cover points

`include "tk_defs.vh"

module tk_neuron_cover_chk (
    input clk,
    input rst_n,
    input update_i,
    input held_i,
    input refractory,
    input fire,
    input sum_high,
    input sum_low
);

  // The clamped sum is written back only on an integrate update
  c_membrane_saturated :
  cover property (@(posedge clk) disable iff (!rst_n)
      update_i && !held_i && !refractory && !fire && (sum_high || sum_low));

endmodule

bind tk_neuron_update tk_neuron_cover_chk u_neuron_cover_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .update_i  (update_i),
    .held_i    (held_i),
    .refractory(refr_reg != {`TK_REFR_W{1'b0}}),
    .fire      (fire),
    .sum_high  (sum_high),
    .sum_low   (sum_low)
);
