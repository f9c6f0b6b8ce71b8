// Layer-1 neuron core

`include "tk_defs.vh"

module tk_neuron_core #(
    parameter N_SPK = 256,
    parameter N_NPC = `TK_N_NPC
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input init_i,
    input [`TK_TICK_W-1:0] phase_next_i,
    input clear_i,
    input held_i,
    input [N_SPK-1:0] spk_i,
    input [`TK_MEMBRANE_W-1:0] cfg_threshold_i,
    input [`TK_MEMBRANE_W-1:0] cfg_reset_i,
    input [`TK_LEAK_W-1:0] cfg_leak_i,
    input [`TK_REFR_W-1:0] cfg_refractory_i,
    input host_go_i,
    input [$clog2(`TK_L1_MACROS)-1:0] host_bank_i,
    input [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] host_code_i,
    output [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] rd_code_o,
    output rd_single_o,
    output rd_double_o,
    output [N_NPC-1:0] spikes_o,
    output invalid_o,
    output uncorr_o,
    output [2:0] corrected_o,
    output [2:0] new_mark_o,
    output mismatch_o
);

  localparam NB = `TK_L1_MACROS;
  localparam WW = `TK_WEIGHT_W;
  localparam SW = `TK_TICK_W;
  localparam SRC_SPACE = 1 << `TK_SRC_W;
  localparam ACC_W = WW + $clog2(`TK_AXONS);
  localparam GSUM_W = WW + $clog2(NB);

  // Schedule within the tick: slot s is read at phase s
  localparam [SW-1:0] DEC_OFFSET = 3;
  localparam [SW-1:0] PHASE_CALC = 4;
  localparam [SW-1:0] PHASE_UPDATE = 5;
  localparam [SW-1:0] PHASE_FIRST = 4;

  // Own triplet of the tick sequencer, loaded with the layer's next phase, which keeps the
  // layer-wide fanout off the decode below
  wire [SW-1:0] phase;
  wire phase_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase_next_i),
      .q_o       (phase),
      .mismatch_o(phase_mismatch)
  );

  wire [SW-1:0] slot_next = phase + 1'b1;
  wire [SW-1:0] dec_slot = phase - DEC_OFFSET;
  wire calc = (phase == PHASE_CALC);
  wire update = (phase == PHASE_UPDATE);
  wire first = (phase == PHASE_FIRST);

  // Spike inputs padded to the source index space
  wire [SRC_SPACE-1:0] spk_space;

  generate
    if (N_SPK < SRC_SPACE) begin : g_pad
      assign spk_space = {{(SRC_SPACE - N_SPK) {1'b0}}, spk_i};
    end else begin : g_full
      assign spk_space = spk_i;
    end
  endgenerate

  // Weight banks, row j in bank j[1:0] at slot j[5:2]
  wire [`TK_ROW_DATA_W-1:0] bank_data[0:NB-1];
  wire [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] bank_code[0:NB-1];
  wire [NB-1:0] bank_single;
  wire [NB-1:0] bank_double;
  wire [NB-1:0] bank_row_marked;
  wire [NB-1:0] bank_marked;
  wire [NB-1:0] bank_corrected;
  wire [NB-1:0] bank_new_mark;
  wire [NB-1:0] bank_active;
  wire [NB-1:0] bank_mismatch;
  reg [NB*N_NPC*WW-1:0] gated_reg;
  wire [N_NPC-1:0] update_mismatch;
  wire [N_NPC-1:0] acc_mismatch;

  genvar m;
  genvar i;

  generate
    for (m = 0; m < NB; m = m + 1) begin : g_bank
      tk_neuron_bank #(
          .N_ROWS(`TK_BANK_ROWS)
      ) u_bank (
          .clk         (clk),
          .rst_n       (rst_n),
          .local_rst_i (local_rst_i),
          .init_i      (init_i),
          .slot_next_i (slot_next),
          .dec_slot_i  (dec_slot),
          .host_go_i   (host_go_i && (host_bank_i == m)),
          .host_code_i (host_code_i),
          .data_o      (bank_data[m]),
          .code_o      (bank_code[m]),
          .single_o    (bank_single[m]),
          .double_o    (bank_double[m]),
          .row_marked_o(bank_row_marked[m]),
          .marked_o    (bank_marked[m]),
          .corrected_o (bank_corrected[m]),
          .new_mark_o  (bank_new_mark[m]),
          .mismatch_o  (bank_mismatch[m])
      );

      // Gate the weights by the source spike
      wire [`TK_SRC_W-1:0] source = bank_data[m][`TK_SRC_W-1:0];
      assign bank_active[m] = spk_space[source] && !bank_double[m] && !bank_row_marked[m];
    end
  endgenerate

  integer b;
  integer n;

  always @(posedge clk) begin
    if (!rst_n) begin
      gated_reg <= {NB * N_NPC * WW{1'b0}};
    end else begin
      for (b = 0; b < NB; b = b + 1) begin
        for (n = 0; n < N_NPC; n = n + 1) begin
          gated_reg[(b*N_NPC+n)*WW+:WW] <=
              bank_active[b] ? bank_data[b][`TK_SRC_W+WW*n+:WW] : {WW{1'b0}};
        end
      end
    end
  end

  // Copy the neuron parameters locally, as they change only in a commit. The
  // copies are triplets, because all neurons of the core read them at the same
  // update. A flipped threshold would fire or silence up to 8 neurons in one
  // tick, and the reset value and refractory count go into the voted state.
  wire [`TK_MEMBRANE_W-1:0] threshold_reg;
  wire [`TK_MEMBRANE_W-1:0] reset_value_reg;
  wire [`TK_REFR_W-1:0] refractory_reg;
  wire threshold_mismatch;
  wire reset_value_mismatch;
  wire refractory_value_mismatch;

  tk_tmr_reg #(
      .WIDTH(`TK_MEMBRANE_W)
  ) u_threshold (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (cfg_threshold_i),
      .q_o       (threshold_reg),
      .mismatch_o(threshold_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_MEMBRANE_W)
  ) u_reset_value (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (cfg_reset_i),
      .q_o       (reset_value_reg),
      .mismatch_o(reset_value_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_REFR_W)
  ) u_refractory_value (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (cfg_refractory_i),
      .q_o       (refractory_reg),
      .mismatch_o(refractory_value_mismatch)
  );

  // Accumulate and update each neuron
  generate
    for (i = 0; i < N_NPC; i = i + 1) begin : g_neuron
      wire [ACC_W-1:0] acc_reg;
      wire [WW-1:0] w0 = gated_reg[(0*N_NPC+i)*WW+:WW];
      wire [WW-1:0] w1 = gated_reg[(1*N_NPC+i)*WW+:WW];
      wire [WW-1:0] w2 = gated_reg[(2*N_NPC+i)*WW+:WW];
      wire [WW-1:0] w3 = gated_reg[(3*N_NPC+i)*WW+:WW];
      wire [GSUM_W-1:0] slot_sum =
          {{(GSUM_W - WW) {w0[WW-1]}}, w0} + {{(GSUM_W - WW) {w1[WW-1]}}, w1} +
          {{(GSUM_W - WW) {w2[WW-1]}}, w2} + {{(GSUM_W - WW) {w3[WW-1]}}, w3};
      wire [ACC_W-1:0] slot_wide = {{(ACC_W - GSUM_W) {slot_sum[GSUM_W-1]}}, slot_sum};

      // Accumulate in a triplet, because the sum of the tick is written into
      // the voted membrane. The kept copies also stop synthesis from merging
      // the accumulator into the sum stage and chaining the slot adders on.
      tk_tmr_reg #(
          .WIDTH(ACC_W)
      ) u_acc (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (1'b1),
          .d_i       (first ? slot_wide : acc_reg + slot_wide),
          .q_o       (acc_reg),
          .mismatch_o(acc_mismatch[i])
      );

      tk_neuron_update #(
          .IN_W(ACC_W)
      ) u_update (
          .clk         (clk),
          .rst_n       (rst_n),
          .clear_i     (clear_i),
          .calc_i      (calc),
          .update_i    (update),
          .held_i      (held_i),
          .input_i     (acc_reg),
          .leak_i      (cfg_leak_i),
          .threshold_i (threshold_reg),
          .reset_i     (reset_value_reg),
          .refractory_i(refractory_reg),
          .spike_o     (spikes_o[i]),
          .mismatch_o  (update_mismatch[i])
      );
    end
  endgenerate

  // Host read of the addressed bank
  assign rd_code_o = bank_code[host_bank_i];
  assign rd_single_o = bank_single[host_bank_i];
  assign rd_double_o = bank_double[host_bank_i];

  // Status towards the layer
  assign invalid_o = |bank_marked;
  assign uncorr_o = |bank_double;
  assign corrected_o = {2'b00, bank_corrected[0]} + {2'b00, bank_corrected[1]} +
      {2'b00, bank_corrected[2]} + {2'b00, bank_corrected[3]};
  assign mismatch_o = phase_mismatch || (|bank_mismatch) || (|update_mismatch) || (|acc_mismatch)
      || threshold_mismatch || reset_value_mismatch || refractory_value_mismatch;
  assign new_mark_o = {2'b00, bank_new_mark[0]} + {2'b00, bank_new_mark[1]} +
      {2'b00, bank_new_mark[2]} + {2'b00, bank_new_mark[3]};

endmodule
