// Layer-2 output neuron

`include "tk_defs.vh"

module tk_neuron_out #(
    parameter N_CORES = `TK_N_CORES,
    parameter N_NPC   = `TK_N_NPC
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input init_i,
    input [`TK_TICK_W-1:0] phase_next_i,
    input clear_i,
    input held_i,
    input [N_CORES*N_NPC-1:0] l1_spikes_i,
    input [`TK_MEMBRANE_W-1:0] cfg_threshold_i,
    input [`TK_MEMBRANE_W-1:0] cfg_reset_i,
    input [`TK_LEAK_W-1:0] cfg_leak_i,
    input [`TK_REFR_W-1:0] cfg_refractory_i,
    input host_go_i,
    input [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] host_code_i,
    output [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] rd_code_o,
    output rd_single_o,
    output rd_double_o,
    output spike_o,
    output invalid_o,
    output uncorr_o,
    output corrected_o,
    output new_mark_o,
    output mismatch_o
);

  localparam WW = `TK_WEIGHT_W;
  localparam SW = `TK_TICK_W;
  localparam N_L1 = N_CORES * N_NPC;
  localparam ACC_W = WW + $clog2(N_L1);
  localparam ROW_SUM_W = WW + $clog2(N_NPC);

  // Schedule: row r is read at phase 4 + r
  localparam [SW-1:0] READ_OFFSET = 4;
  localparam [SW-1:0] DEC_OFFSET = 7;
  localparam [SW-1:0] PHASE_FIRST = 8;
  localparam [SW-1:0] PHASE_CALC = 8;
  localparam [SW-1:0] PHASE_UPDATE = 9;

  // Own triplet of the tick sequencer, loaded with the layer's next phase, which keeps the
  // layer-wide fanout off the decode below
  wire [SW-1:0] phase;
  wire phase_mismatch;
  wire bank_mismatch;
  wire update_mismatch;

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

  wire [SW-1:0] slot_next = phase + 1'b1 - READ_OFFSET;
  wire [SW-1:0] dec_slot = phase - DEC_OFFSET;
  wire first = (phase == PHASE_FIRST);
  wire calc = (phase == PHASE_CALC);
  wire update = (phase == PHASE_UPDATE);

  wire [`TK_ROW_DATA_W-1:0] bank_data;
  wire [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] bank_code;
  wire bank_single;
  wire bank_double;
  wire bank_row_marked;

  tk_neuron_bank #(
      .N_ROWS(N_CORES)
  ) u_bank (
      .clk         (clk),
      .rst_n       (rst_n),
      .local_rst_i (local_rst_i),
      .init_i      (init_i),
      .slot_next_i (slot_next),
      .dec_slot_i  (dec_slot),
      .host_go_i   (host_go_i),
      .host_code_i (host_code_i),
      .data_o      (bank_data),
      .code_o      (bank_code),
      .single_o    (bank_single),
      .double_o    (bank_double),
      .row_marked_o(bank_row_marked),
      .marked_o    (invalid_o),
      .corrected_o (corrected_o),
      .new_mark_o  (new_mark_o),
      .mismatch_o  (bank_mismatch)
  );

  // Gate row r by the spikes of core r
  localparam [SW:0] ROWS_USED = N_CORES;
  wire row_used = ({1'b0, dec_slot} < ROWS_USED);
  wire [N_NPC-1:0] core_spikes;
  wire active = row_used && !bank_double && !bank_row_marked;

  generate
    if (N_CORES < (1 << SW)) begin : g_pad
      wire [(1<<SW)*N_NPC-1:0] spikes_pad = {{((1 << SW) - N_CORES) * N_NPC{1'b0}}, l1_spikes_i};
      assign core_spikes = spikes_pad[dec_slot*N_NPC+:N_NPC];
    end else begin : g_full
      assign core_spikes = l1_spikes_i[dec_slot*N_NPC+:N_NPC];
    end
  endgenerate

  // Gate the weights and add them in pairs before the register, which takes one adder level
  // off the accumulate path. N_NPC must be even. The pair sums are a triplet, because a flip of
  // the top bit of a sum would move the tick input by twice the largest weight.
  localparam N_PAIRS = N_NPC / 2;
  localparam PAIR_W = WW + 1;

  reg [N_NPC*WW-1:0] gated;
  reg [N_PAIRS*PAIR_W-1:0] pair_next;
  wire [N_PAIRS*PAIR_W-1:0] pair_reg;
  wire pair_mismatch;
  integer i;

  always @* begin
    for (i = 0; i < N_NPC; i = i + 1) begin
      gated[i*WW+:WW] = (active && core_spikes[i]) ? bank_data[`TK_SRC_W+WW*i+:WW] : {WW{1'b0}};
    end
    for (i = 0; i < N_PAIRS; i = i + 1) begin
      pair_next[i*PAIR_W+:PAIR_W] = {gated[2*i*WW+WW-1], gated[2*i*WW+:WW]} +
          {gated[(2*i+1)*WW+WW-1], gated[(2*i+1)*WW+:WW]};
    end
  end

  tk_tmr_reg #(
      .WIDTH(N_PAIRS * PAIR_W)
  ) u_pair (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (pair_next),
      .q_o       (pair_reg),
      .mismatch_o(pair_mismatch)
  );

  // Sum the row and accumulate
  reg [ROW_SUM_W-1:0] row_node[0:2*N_PAIRS-2];
  wire [ROW_SUM_W-1:0] row_sum = row_node[0];

  // Add as a balanced tree, leaves at N_PAIRS - 1 and up
  always @* begin
    for (i = 0; i < N_PAIRS; i = i + 1) begin
      row_node[N_PAIRS-1+i] = {
        {(ROW_SUM_W - PAIR_W) {pair_reg[i*PAIR_W+PAIR_W-1]}}, pair_reg[i*PAIR_W+:PAIR_W]
      };
    end
    for (i = N_PAIRS - 2; i >= 0; i = i - 1) begin
      row_node[i] = row_node[2*i+1] + row_node[2*i+2];
    end
  end

  // Accumulate in a triplet, because the sum of the tick is written into the
  // voted membrane. The kept copies also stop synthesis from merging the
  // accumulator into the sum stage and chaining the row adders on.
  wire [ACC_W-1:0] acc_reg;
  wire [ACC_W-1:0] row_wide = {{(ACC_W - ROW_SUM_W) {row_sum[ROW_SUM_W-1]}}, row_sum};
  wire acc_mismatch;

  tk_tmr_reg #(
      .WIDTH(ACC_W)
  ) u_acc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (first ? row_wide : acc_reg + row_wide),
      .q_o       (acc_reg),
      .mismatch_o(acc_mismatch)
  );

  // Copy the neuron parameters locally, as they change only in a commit. The
  // reset value and refractory count are written into the voted state at an
  // update, so their copies are triplets. The threshold only decides a spike.
  reg [`TK_MEMBRANE_W-1:0] threshold_reg;
  wire [`TK_MEMBRANE_W-1:0] reset_value_reg;
  wire [`TK_REFR_W-1:0] refractory_reg;
  wire reset_value_mismatch;
  wire refractory_value_mismatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      threshold_reg <= {`TK_MEMBRANE_W{1'b0}};
    end else begin
      threshold_reg <= cfg_threshold_i;
    end
  end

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
      .spike_o     (spike_o),
      .mismatch_o  (update_mismatch)
  );

  assign rd_code_o = bank_code;
  assign rd_single_o = bank_single;
  assign rd_double_o = bank_double;
  assign uncorr_o = bank_double && row_used;
  assign mismatch_o = phase_mismatch || bank_mismatch || update_mismatch || pair_mismatch
      || acc_mismatch || reset_value_mismatch || refractory_value_mismatch;

endmodule
