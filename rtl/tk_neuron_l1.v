// Layer-1 neuron array

`include "tk_defs.vh"

module tk_neuron_l1 #(
    parameter N_SPK   = 256,
    parameter N_CORES = `TK_N_CORES,
    parameter N_NPC   = `TK_N_NPC
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input hold_i,
    input flush_i,
    input spk_valid_i,
    input [N_SPK-1:0] spk_vec_i,
    input spk_overflow_i,
    input spk_held_i,
    input [N_CORES*`TK_MEMBRANE_W-1:0] cfg_threshold_i,
    input [N_CORES*`TK_MEMBRANE_W-1:0] cfg_reset_i,
    input [N_CORES*`TK_LEAK_W-1:0] cfg_leak_i,
    input [N_CORES*`TK_REFR_W-1:0] cfg_refractory_i,
    input wt_req_i,
    input wt_write_i,
    input [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_i,
    input [`TK_ROW_DATA_W-1:0] wt_wdata_i,
    output wt_ack_o,
    output wt_err_o,
    output [`TK_ROW_DATA_W-1:0] wt_rdata_o,
    output [1:0] wt_status_o,
    output l1_valid_o,
    output [N_CORES*N_NPC-1:0] l1_spikes_o,
    output [`TK_NNF_W-1:0] l1_flags_o,
    output [N_CORES-1:0] core_invalid_o,
    output ecc_fault_o,
    output [`TK_SMALL_CNT_W-1:0] corrected_count_o,
    output [`TK_SMALL_CNT_W-1:0] uncorrectable_count_o,
    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam SW = `TK_TICK_W;
  localparam CW = `TK_SMALL_CNT_W;
  localparam EVT_W = 8;
  localparam MW = `TK_MEMBRANE_W;
  localparam INIT_CYCLES = `TK_TICK + 4;
  localparam INIT_W = $clog2(INIT_CYCLES + 1);

  // Tick phases: rows are read in phases 0 to 15 of tick k + 1
  localparam [SW-1:0] PHASE_CAPTURE = 2;
  localparam [SW-1:0] PHASE_READ_CAPTURE = 3;
  localparam [SW-1:0] PHASE_UPDATE = 5;
  localparam [SW-1:0] PHASE_LAST_DEC = 2;
  localparam [SW-1:0] PHASE_FIRST_DEC = 3;
  localparam [SW-1:0] PHASE_FLAGS_COPY = 1;

  // Tick sequencer, triplicated. It runs on its own and is loaded from the time base only by a
  // local reset, so a sequencer that has left step with the time base stops the heartbeat and
  // marks its ticks held until the watchdog resets the unit.
  wire [SW-1:0] phase;
  wire [SW-1:0] phase_next = local_rst_i ? timebase_i[SW-1:0] + 1'b1 : phase + 1'b1;
  wire in_step = (phase == timebase_i[SW-1:0]);
  wire phase_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase_next),
      .q_o       (phase),
      .mismatch_o(phase_mismatch)
  );

  // Second triplet of the sequencer for the schedule, loaded with the same next value, which
  // keeps the heartbeat and step check off the wide phase decode
  wire [SW-1:0] schedule_reg;
  wire schedule_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW)
  ) u_schedule (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase_next),
      .q_o       (schedule_reg),
      .mismatch_o(schedule_mismatch)
  );

  // Write zero rows into every slot after reset. The count is triplicated because an upset
  // would restart the zero writes and erase the weights.
  wire [INIT_W-1:0] init_count;
  wire init = (init_count != {INIT_W{1'b0}});
  wire init_mismatch;

  tk_tmr_reg #(
      .WIDTH      (INIT_W),
      .RESET_VALUE(INIT_CYCLES[INIT_W-1:0])
  ) u_init_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (init),
      .d_i       (init_count - 1'b1),
      .q_o       (init_count),
      .mismatch_o(init_mismatch)
  );

  // Latch S(k) for the lookups of phases 3 to 2
  reg [N_SPK-1:0] spk_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spk_reg <= {N_SPK{1'b0}};
    end else if (schedule_reg == PHASE_CAPTURE) begin
      spk_reg <= spk_vec_i;
    end
  end

  // Per-tick flags, triplicated, because an upset would flag a good tick
  wire in_overflow_reg;
  wire in_held_reg;
  wire tick_overflow_reg;
  wire tick_in_held_reg;
  wire in_flags_mismatch;
  wire tick_in_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_in_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (schedule_reg == PHASE_CAPTURE),
      .d_i       ({spk_overflow_i, spk_held_i}),
      .q_o       ({in_overflow_reg, in_held_reg}),
      .mismatch_o(in_flags_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b01)
  ) u_tick_in_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (schedule_reg == PHASE_FLAGS_COPY),
      .d_i       ({in_overflow_reg, in_held_reg}),
      .q_o       ({tick_overflow_reg, tick_in_held_reg}),
      .mismatch_o(tick_in_mismatch)
  );

  // Stretch a flush by two cycles, so that a flush in the two cycles before a capture holds
  // that tick too. Its input was complete before the flush, from hits under the old set.
  wire [1:0] flush_delay;
  wire flush_delay_mismatch;

  tk_tmr_reg #(
      .WIDTH(2)
  ) u_flush_delay (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({flush_delay[0], flush_i}),
      .q_o       (flush_delay),
      .mismatch_o(flush_delay_mismatch)
  );

  // Own held window, from the capture to the update (20 cycles)
  wire own_held = hold_i || local_rst_i || settle_i || init || !in_step || flush_i || (|flush_delay);
  wire clear = hold_i || flush_i || local_rst_i;
  wire held_run_reg;
  wire held_early_reg;
  wire held_run_next = (schedule_reg == PHASE_CAPTURE) ? own_held : (held_run_reg || own_held);
  wire held_early_next = (schedule_reg == PHASE_FLAGS_COPY) ? (held_run_reg || own_held) :
      held_early_reg;
  wire held_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b11)
  ) u_held (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({held_run_next, held_early_next}),
      .q_o       ({held_run_reg, held_early_reg}),
      .mismatch_o(held_mismatch)
  );

  wire tick_held = held_early_reg || held_run_reg || own_held || tick_in_held_reg;

  // Host access
  wire host_go;
  wire [`TK_WADDR_IDX_W-1:0] host_idx;
  wire [`TK_WADDR_ROW_W-1:0] host_row;
  wire [CODE_W-1:0] host_code;
  wire [CODE_W-1:0] core_rd_code[0:N_CORES-1];
  wire [N_CORES-1:0] core_rd_single;
  wire [N_CORES-1:0] core_rd_double;
  reg [CODE_W-1:0] rd_code;
  reg rd_single;
  reg rd_double;
  wire port_mismatch;
  integer r;

  // Select the addressed core for a host read
  always @* begin
    rd_code   = {CODE_W{1'b0}};
    rd_single = 1'b0;
    rd_double = 1'b0;
    for (r = 0; r < N_CORES; r = r + 1) begin
      if (host_idx == r[`TK_WADDR_IDX_W-1:0]) begin
        rd_code   = core_rd_code[r];
        rd_single = core_rd_single[r];
        rd_double = core_rd_double[r];
      end
    end
  end

  tk_weight_port #(
      .LAYER      (0),
      .N_IDX      (N_CORES),
      .N_ROWS     (`TK_AXONS),
      .SLOT_LSB   (2),
      .WRITE_PHASE(0),
      .READ_PHASE (PHASE_READ_CAPTURE)
  ) u_port (
      .clk        (clk),
      .rst_n      (rst_n),
      .local_rst_i(local_rst_i),
      .hold_i     (hold_i),
      .phase_i    (schedule_reg),
      .wt_req_i   (wt_req_i),
      .wt_write_i (wt_write_i),
      .wt_addr_i  (wt_addr_i),
      .wt_wdata_i (wt_wdata_i),
      .wt_ack_o   (wt_ack_o),
      .wt_err_o   (wt_err_o),
      .wt_rdata_o (wt_rdata_o),
      .wt_status_o(wt_status_o),
      .host_go_o  (host_go),
      .host_idx_o (host_idx),
      .host_row_o (host_row),
      .host_code_o(host_code),
      .rd_code_i  (rd_code),
      .rd_single_i(rd_single),
      .rd_double_i(rd_double),
      .mismatch_o (port_mismatch)
  );

  // Cores
  wire [  N_CORES-1:0] core_invalid;
  wire [  N_CORES-1:0] core_uncorr;
  wire [3*N_CORES-1:0] core_corrected;
  wire [3*N_CORES-1:0] core_new_mark;
  wire [  N_CORES-1:0] core_mismatch;

  genvar c;

  generate
    for (c = 0; c < N_CORES; c = c + 1) begin : g_core
      tk_neuron_core #(
          .N_SPK(N_SPK),
          .N_NPC(N_NPC)
      ) u_core (
          .clk             (clk),
          .rst_n           (rst_n),
          .local_rst_i     (local_rst_i),
          .init_i          (init),
          .phase_next_i    (phase_next),
          .clear_i         (clear),
          .held_i          (tick_held),
          .spk_i           (spk_reg),
          .cfg_threshold_i (cfg_threshold_i[c*MW+:MW]),
          .cfg_reset_i     (cfg_reset_i[c*MW+:MW]),
          .cfg_leak_i      (cfg_leak_i[c*`TK_LEAK_W+:`TK_LEAK_W]),
          .cfg_refractory_i(cfg_refractory_i[c*`TK_REFR_W+:`TK_REFR_W]),
          .host_go_i       (host_go && (host_idx == c)),
          .host_bank_i     (host_row[1:0]),
          .host_code_i     (host_code),
          .rd_code_o       (core_rd_code[c]),
          .rd_single_o     (core_rd_single[c]),
          .rd_double_o     (core_rd_double[c]),
          .spikes_o        (l1_spikes_o[c*N_NPC+:N_NPC]),
          .invalid_o       (core_invalid[c]),
          .uncorr_o        (core_uncorr[c]),
          .corrected_o     (core_corrected[3*c+:3]),
          .new_mark_o      (core_new_mark[3*c+:3]),
          .mismatch_o      (core_mismatch[c])
      );
    end
  endgenerate

  // Uncorrectable rows read for the tick (decode phases 3 to 2)
  wire any_uncorr = |core_uncorr;
  wire uncorr_run_reg;
  wire tick_uncorr_reg;
  wire uncorr_run_next = (schedule_reg == PHASE_FIRST_DEC) ? any_uncorr :
      (uncorr_run_reg || any_uncorr);
  wire tick_uncorr_next = (schedule_reg == PHASE_LAST_DEC) ? (uncorr_run_reg || any_uncorr) :
      tick_uncorr_reg;
  wire uncorr_mismatch;

  tk_tmr_reg #(
      .WIDTH(2)
  ) u_uncorr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({uncorr_run_next, tick_uncorr_next}),
      .q_o       ({uncorr_run_reg, tick_uncorr_reg}),
      .mismatch_o(uncorr_mismatch)
  );

  // Hand over from tick 0 on, whose update falls in the third tick after reset
  wire past_first = (timebase_i[`TK_TIMEBASE_W-1:SW] >= 2);
  wire primed_reg;
  wire primed_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_primed (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (schedule_reg == PHASE_UPDATE && past_first),
      .d_i       (1'b1),
      .q_o       (primed_reg),
      .mismatch_o(primed_mismatch)
  );

  // Beat at every update while in step
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (phase == PHASE_UPDATE) && in_step;
    end
  end

  // Tick output, valid from phase 6, with the valid strobe and flags triplicated
  wire valid_reg;
  wire [`TK_NNF_W-1:0] flags_reg;
  reg [`TK_NNF_W-1:0] flags_next;
  wire output_mismatch;

  always @* begin
    flags_next = {`TK_NNF_W{1'b0}};
    flags_next[`TK_NNF_OVERFLOW] = tick_overflow_reg;
    flags_next[`TK_NNF_UNCORR] = tick_uncorr_reg;
    flags_next[`TK_NNF_INVALID] = tick_uncorr_reg || (|core_invalid);
    flags_next[`TK_NNF_HELD] = tick_held;
    if (schedule_reg != PHASE_UPDATE) begin
      flags_next = flags_reg;
    end
  end

  tk_tmr_reg #(
      .WIDTH(1 + `TK_NNF_W)
  ) u_output (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({(schedule_reg == PHASE_UPDATE) && (primed_reg || past_first), flags_next}),
      .q_o       ({valid_reg, flags_reg}),
      .mismatch_o(output_mismatch)
  );

  // Triplicate the NN_INVALID flags, because a host read takes them as they stand
  wire [N_CORES-1:0] invalid_reg;
  wire invalid_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_CORES)
  ) u_invalid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (core_invalid),
      .q_o       (invalid_reg),
      .mismatch_o(invalid_mismatch)
  );

  // Error counters
  wire [CW-1:0] corrected_inc_reg;
  wire [CW-1:0] new_mark_inc_reg;
  integer k;

  reg [EVT_W-1:0] corrected_node[0:2*N_CORES-2];
  reg [EVT_W-1:0] new_mark_node[0:2*N_CORES-2];
  wire [CW-1:0] corrected_sum = {{(CW - EVT_W) {1'b0}}, corrected_node[0]};
  wire [CW-1:0] new_mark_sum = {{(CW - EVT_W) {1'b0}}, new_mark_node[0]};

  // Add the event counts as balanced trees
  always @* begin
    for (k = 0; k < N_CORES; k = k + 1) begin
      corrected_node[N_CORES-1+k] = {{(EVT_W - 3) {1'b0}}, core_corrected[3*k+:3]};
      new_mark_node[N_CORES-1+k]  = {{(EVT_W - 3) {1'b0}}, core_new_mark[3*k+:3]};
    end
    for (k = N_CORES - 2; k >= 0; k = k - 1) begin
      corrected_node[k] = corrected_node[2*k+1] + corrected_node[2*k+2];
      new_mark_node[k]  = new_mark_node[2*k+1] + new_mark_node[2*k+2];
    end
  end

  // Triplicate the increments, because an upset would leave a count wrong
  wire increment_mismatch;

  tk_tmr_reg #(
      .WIDTH(2 * CW)
  ) u_increment (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({corrected_sum, new_mark_sum}),
      .q_o       ({corrected_inc_reg, new_mark_inc_reg}),
      .mismatch_o(increment_mismatch)
  );

  // Triplicate the fault pulse, because an upset would log a false WEIGHT_ECC
  wire fault_reg;
  wire fault_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ((new_mark_sum != {CW{1'b0}})),
      .q_o       (fault_reg),
      .mismatch_o(fault_mismatch)
  );

  wire [CW-1:0] corrected_count;
  wire [CW-1:0] uncorrectable_count;
  wire corrected_mismatch;
  wire uncorrectable_mismatch;

  tk_tmr_reg #(
      .WIDTH      (CW),
      .RESET_VALUE({CW{1'b0}})
  ) u_corrected_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (corrected_count + corrected_inc_reg),
      .q_o       (corrected_count),
      .mismatch_o(corrected_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH      (CW),
      .RESET_VALUE({CW{1'b0}})
  ) u_uncorrectable_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (uncorrectable_count + new_mark_inc_reg),
      .q_o       (uncorrectable_count),
      .mismatch_o(uncorrectable_mismatch)
  );

  // The schedule follows the time base, so the handover strobe is not needed
  wire unused_inputs = &{1'b0, spk_valid_i, host_row[`TK_WADDR_ROW_W-1:2]};

  // Gather the triplet mismatches of the layer. The gathering register is a triplet
  // too, so an upset in it is counted once like any other.
  wire any_mismatch = phase_mismatch || schedule_mismatch || init_mismatch || in_flags_mismatch ||
      tick_in_mismatch || flush_delay_mismatch || held_mismatch || port_mismatch ||
      (|core_mismatch) || uncorr_mismatch || primed_mismatch || output_mismatch ||
      increment_mismatch || fault_mismatch || corrected_mismatch || uncorrectable_mismatch ||
      invalid_mismatch;
  wire tmr_mismatch_reg;
  wire own_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mismatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (any_mismatch || own_mismatch),
      .q_o       (tmr_mismatch_reg),
      .mismatch_o(own_mismatch)
  );

  assign l1_valid_o = valid_reg;
  assign l1_flags_o = flags_reg;
  assign core_invalid_o = invalid_reg;
  assign ecc_fault_o = fault_reg;
  assign corrected_count_o = corrected_count;
  assign uncorrectable_count_o = uncorrectable_count;
  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = tmr_mismatch_reg;

endmodule
