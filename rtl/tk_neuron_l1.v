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
    output heartbeat_o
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
  wire unused_phase_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase_next),
      .q_o       (phase),
      .mismatch_o(unused_phase_mismatch)
  );

  // Plain copy of the sequencer for the schedule, loaded with the same next value, which keeps
  // the voter out of the wide phase decode. An upset in it lasts one cycle.
  reg [SW-1:0] schedule_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      schedule_reg <= {SW{1'b0}};
    end else begin
      schedule_reg <= phase_next;
    end
  end

  // Write zero rows into every slot after reset. The count is triplicated because an upset
  // would restart the zero writes and erase the weights.
  wire [INIT_W-1:0] init_count;
  wire init = (init_count != {INIT_W{1'b0}});
  wire unused_init_mismatch;

  tk_tmr_reg #(
      .WIDTH      (INIT_W),
      .RESET_VALUE(INIT_CYCLES[INIT_W-1:0])
  ) u_init_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (init),
      .d_i       (init_count - 1'b1),
      .q_o       (init_count),
      .mismatch_o(unused_init_mismatch)
  );

  // Latch S(k) for the lookups of phases 3 to 2
  reg [N_SPK-1:0] spk_reg;
  reg in_overflow_reg;
  reg in_held_reg;
  reg tick_overflow_reg;
  reg tick_in_held_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      spk_reg <= {N_SPK{1'b0}};
      in_overflow_reg <= 1'b0;
      in_held_reg <= 1'b1;
    end else if (schedule_reg == PHASE_CAPTURE) begin
      spk_reg <= spk_vec_i;
      in_overflow_reg <= spk_overflow_i;
      in_held_reg <= spk_held_i;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_overflow_reg <= 1'b0;
      tick_in_held_reg  <= 1'b1;
    end else if (schedule_reg == PHASE_FLAGS_COPY) begin
      tick_overflow_reg <= in_overflow_reg;
      tick_in_held_reg  <= in_held_reg;
    end
  end

  // Own held window, from the capture to the update (20 cycles)
  wire own_held = hold_i || local_rst_i || settle_i || init || !in_step;
  wire clear = hold_i || flush_i || local_rst_i;
  reg  held_run_reg;
  reg  held_early_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_run_reg   <= 1'b1;
      held_early_reg <= 1'b1;
    end else begin
      if (schedule_reg == PHASE_CAPTURE) begin
        held_run_reg <= own_held;
      end else begin
        held_run_reg <= held_run_reg || own_held;
      end
      if (schedule_reg == PHASE_FLAGS_COPY) begin
        held_early_reg <= held_run_reg || own_held;
      end
    end
  end

  wire tick_held = held_early_reg || held_run_reg || own_held || tick_in_held_reg;

  // Host access
  wire host_go;
  wire [`TK_WADDR_IDX_W-1:0] host_idx;
  wire [`TK_WADDR_ROW_W-1:0] host_row;
  wire [CODE_W-1:0] host_code;
  wire [`TK_ROW_DATA_W-1:0] core_rd_data[0:N_CORES-1];
  wire [N_CORES-1:0] core_rd_single;
  wire [N_CORES-1:0] core_rd_double;
  reg [`TK_ROW_DATA_W-1:0] rd_data;
  reg rd_single;
  reg rd_double;
  integer r;

  // Select the addressed core for a host read
  always @* begin
    rd_data   = {`TK_ROW_DATA_W{1'b0}};
    rd_single = 1'b0;
    rd_double = 1'b0;
    for (r = 0; r < N_CORES; r = r + 1) begin
      if (host_idx == r[`TK_WADDR_IDX_W-1:0]) begin
        rd_data   = core_rd_data[r];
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
      .rd_data_i  (rd_data),
      .rd_single_i(rd_single),
      .rd_double_i(rd_double)
  );

  // Cores
  wire [  N_CORES-1:0] core_invalid;
  wire [  N_CORES-1:0] core_uncorr;
  wire [3*N_CORES-1:0] core_corrected;
  wire [3*N_CORES-1:0] core_new_mark;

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
          .phase_i         (schedule_reg),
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
          .rd_data_o       (core_rd_data[c]),
          .rd_single_o     (core_rd_single[c]),
          .rd_double_o     (core_rd_double[c]),
          .spikes_o        (l1_spikes_o[c*N_NPC+:N_NPC]),
          .invalid_o       (core_invalid[c]),
          .uncorr_o        (core_uncorr[c]),
          .corrected_o     (core_corrected[3*c+:3]),
          .new_mark_o      (core_new_mark[3*c+:3])
      );
    end
  endgenerate

  // Uncorrectable rows read for the tick (decode phases 3 to 2)
  wire any_uncorr = |core_uncorr;
  reg  uncorr_run_reg;
  reg  tick_uncorr_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      uncorr_run_reg  <= 1'b0;
      tick_uncorr_reg <= 1'b0;
    end else begin
      if (schedule_reg == PHASE_FIRST_DEC) begin
        uncorr_run_reg <= any_uncorr;
      end else begin
        uncorr_run_reg <= uncorr_run_reg || any_uncorr;
      end
      if (schedule_reg == PHASE_LAST_DEC) begin
        tick_uncorr_reg <= uncorr_run_reg || any_uncorr;
      end
    end
  end

  // Hand over from tick 0 on, whose update falls in the third tick after reset
  wire past_first = (timebase_i[`TK_TIMEBASE_W-1:SW] >= 2);
  reg  primed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      primed_reg <= 1'b0;
    end else if (schedule_reg == PHASE_UPDATE && past_first) begin
      primed_reg <= 1'b1;
    end
  end

  // Beat at every update while in step
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (phase == PHASE_UPDATE) && in_step;
    end
  end

  // Tick output, valid from phase 6
  reg valid_reg;
  reg [`TK_NNF_W-1:0] flags_reg;
  reg [N_CORES-1:0] invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      flags_reg   <= {`TK_NNF_W{1'b0}};
      invalid_reg <= {N_CORES{1'b0}};
    end else begin
      valid_reg   <= (schedule_reg == PHASE_UPDATE) && (primed_reg || past_first);
      invalid_reg <= core_invalid;
      if (schedule_reg == PHASE_UPDATE) begin
        flags_reg[`TK_NNF_OVERFLOW] <= tick_overflow_reg;
        flags_reg[`TK_NNF_UNCORR] <= tick_uncorr_reg;
        flags_reg[`TK_NNF_INVALID] <= tick_uncorr_reg || (|core_invalid);
        flags_reg[`TK_NNF_HELD] <= tick_held;
      end
    end
  end

  // Error counters
  reg [CW-1:0] corrected_inc_reg;
  reg [CW-1:0] new_mark_inc_reg;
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

  always @(posedge clk) begin
    if (!rst_n) begin
      corrected_inc_reg <= {CW{1'b0}};
      new_mark_inc_reg  <= {CW{1'b0}};
    end else begin
      corrected_inc_reg <= corrected_sum;
      new_mark_inc_reg  <= new_mark_sum;
    end
  end

  // Triplicate the fault pulse, because an upset would log a false WEIGHT_ECC
  wire fault_reg;
  wire unused_fault_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ((new_mark_sum != {CW{1'b0}})),
      .q_o       (fault_reg),
      .mismatch_o(unused_fault_mismatch)
  );

  wire [CW-1:0] corrected_count;
  wire [CW-1:0] uncorrectable_count;
  wire unused_corrected_mismatch;
  wire unused_uncorrectable_mismatch;

  tk_tmr_reg #(
      .WIDTH      (CW),
      .RESET_VALUE({CW{1'b0}})
  ) u_corrected_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (corrected_count + corrected_inc_reg),
      .q_o       (corrected_count),
      .mismatch_o(unused_corrected_mismatch)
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
      .mismatch_o(unused_uncorrectable_mismatch)
  );

  // The schedule follows the time base, so the handover strobe is not needed
  wire unused_inputs = &{1'b0, spk_valid_i, host_row[`TK_WADDR_ROW_W-1:2]};

  assign l1_valid_o = valid_reg;
  assign l1_flags_o = flags_reg;
  assign core_invalid_o = invalid_reg;
  assign ecc_fault_o = fault_reg;
  assign corrected_count_o = corrected_count;
  assign uncorrectable_count_o = uncorrectable_count;
  assign heartbeat_o = heartbeat_reg;

endmodule
