// Neuron membrane update

`include "tk_defs.vh"

module tk_neuron_update #(
    parameter IN_W = 12
) (
    input clk,
    input rst_n,
    input clear_i,
    input calc_i,
    input update_i,
    input held_i,
    input [IN_W-1:0] input_i,
    input [`TK_LEAK_W-1:0] leak_i,
    input [`TK_MEMBRANE_W-1:0] threshold_i,
    input [`TK_MEMBRANE_W-1:0] reset_i,
    input [`TK_REFR_W-1:0] refractory_i,
    output spike_o,
    output mismatch_o
);

  localparam MW = `TK_MEMBRANE_W;
  localparam SUM_W = MW + 2;
  localparam [MW-1:0] MEMBRANE_MAX = {1'b0, {(MW - 1) {1'b1}}};
  localparam [MW-1:0] MEMBRANE_MIN = {1'b1, {(MW - 1) {1'b0}}};

  wire [MW-1:0] membrane_reg;
  reg [MW-1:0] membrane_next;
  wire [`TK_REFR_W-1:0] refr_reg;
  reg [`TK_REFR_W-1:0] refr_next;
  reg spike_reg;
  reg spike_next;

  // The registers of the update datapath (leak shift, shifted membrane, leak
  // term and sum) are triplets. A single upset in any of them at the update
  // would otherwise be written into the voted membrane, where the part of the
  // error below 2^k never leaks away.
  wire leak_mismatch;
  wire shifted_mismatch;
  wire leaked_mismatch;
  wire sum_mismatch;

  // Keep a local copy of the leak shift per neuron, which takes the
  // configuration voter and its fanout off the shifter select. The shift
  // changes only in a commit, whose flush clears the membrane.
  wire [`TK_LEAK_W-1:0] leak_reg;

  tk_tmr_reg #(
      .WIDTH(`TK_LEAK_W)
  ) u_leak (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (leak_i),
      .q_o       (leak_reg),
      .mismatch_o(leak_mismatch)
  );

  // Shift the membrane a cycle ahead of the leak subtract. The membrane
  // changes only in the update cycle or a clear, and the next calc cycle is
  // many cycles later, so the leak term still settles well before it is summed.
  wire [MW-1:0] shifted_reg;
  wire signed [MW-1:0] shifted = $signed(membrane_reg) >>> leak_reg;

  tk_tmr_reg #(
      .WIDTH(MW)
  ) u_shifted (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (clear_i ? {MW{1'b0}} : $unsigned(shifted)),
      .q_o       (shifted_reg),
      .mismatch_o(shifted_mismatch)
  );

  // Leak term v - (v >>> k), always within the membrane range
  wire [MW-1:0] leaked_reg;
  wire [MW-1:0] leaked = membrane_reg - shifted_reg;

  tk_tmr_reg #(
      .WIDTH(MW)
  ) u_leaked (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (clear_i ? {MW{1'b0}} : leaked),
      .q_o       (leaked_reg),
      .mismatch_o(leaked_mismatch)
  );

  // Add the tick input without overflow
  wire [SUM_W-1:0] leaked_wide = {{(SUM_W - MW) {leaked_reg[MW-1]}}, leaked_reg};
  wire [SUM_W-1:0] input_wide = {{(SUM_W - IN_W) {input_i[IN_W-1]}}, input_i};

  // Select after the adder, so the late clear only drives the select. Keep
  // the sum as a net, because synthesis otherwise moves the clear back onto
  // the adder operand and puts the whole carry chain behind the flush.
  (* keep *)
  wire [SUM_W-1:0] sum_leaked;

  assign sum_leaked = leaked_wide + input_wide;
  wire [SUM_W-1:0] sum_next = clear_i ? input_wide : sum_leaked;
  wire [SUM_W-1:0] sum_reg;

  tk_tmr_reg #(
      .WIDTH(SUM_W)
  ) u_sum (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (calc_i),
      .d_i       (sum_next),
      .q_o       (sum_reg),
      .mismatch_o(sum_mismatch)
  );

  // Clamp to 16 bits
  wire sum_high = !sum_reg[SUM_W-1] && (sum_reg[SUM_W-2:MW-1] != {(SUM_W - MW) {1'b0}});
  wire sum_low = sum_reg[SUM_W-1] && (sum_reg[SUM_W-2:MW-1] != {(SUM_W - MW) {1'b1}});
  wire [MW-1:0] clamped = sum_high ? MEMBRANE_MAX : (sum_low ? MEMBRANE_MIN : sum_reg[MW-1:0]);
  wire fire = $signed(clamped) >= $signed(threshold_i);

  // Select refractory, spike or integrate
  always @* begin
    membrane_next = membrane_reg;
    refr_next = refr_reg;
    spike_next = spike_reg;
    if (update_i) begin
      if (held_i) begin
        membrane_next = {MW{1'b0}};
        refr_next = {`TK_REFR_W{1'b0}};
        spike_next = 1'b0;
      end else if (refr_reg != {`TK_REFR_W{1'b0}}) begin
        membrane_next = reset_i;
        refr_next = refr_reg - 1'b1;
        spike_next = 1'b0;
      end else if (fire) begin
        membrane_next = reset_i;
        refr_next = refractory_i;
        spike_next = 1'b1;
      end else begin
        membrane_next = clamped;
        spike_next = 1'b0;
      end
    end
  end

  // Clear on hold, flush and local reset. The membrane and refractory count are triplets,
  // because the leak never removes an error below 2^k and a wrong count silences the neuron.
  wire membrane_mismatch;
  wire refr_mismatch;

  tk_tmr_reg #(
      .WIDTH(MW)
  ) u_membrane (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (update_i || clear_i),
      .d_i       (clear_i ? {MW{1'b0}} : membrane_next),
      .q_o       (membrane_reg),
      .mismatch_o(membrane_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_REFR_W)
  ) u_refractory (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (update_i || clear_i),
      .d_i       (clear_i ? {`TK_REFR_W{1'b0}} : refr_next),
      .q_o       (refr_reg),
      .mismatch_o(refr_mismatch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      spike_reg <= 1'b0;
    end else if (update_i && clear_i) begin
      spike_reg <= 1'b0;
    end else begin
      spike_reg <= spike_next;
    end
  end

  assign spike_o = spike_reg;
  assign mismatch_o = membrane_mismatch || refr_mismatch || leak_mismatch || shifted_mismatch
      || leaked_mismatch || sum_mismatch;

endmodule
