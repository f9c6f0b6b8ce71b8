// Layer-2 output neurons and readout

`include "tk_defs.vh"

module tk_neuron_l2 #(
    parameter N_CORES = `TK_N_CORES,
    parameter N_NPC   = `TK_N_NPC,
    parameter N_OUT   = `TK_N_OUT
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input hold_i,
    input flush_i,
    input l1_valid_i,
    input [N_CORES*N_NPC-1:0] l1_spikes_i,
    input [`TK_NNF_W-1:0] l1_flags_i,
    input [`TK_MEMBRANE_W-1:0] cfg_threshold_i,
    input [`TK_MEMBRANE_W-1:0] cfg_reset_i,
    input [`TK_LEAK_W-1:0] cfg_leak_i,
    input [`TK_REFR_W-1:0] cfg_refractory_i,
    input wt_req_i,
    input wt_write_i,
    input [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_i,
    input [`TK_ROW_DATA_W-1:0] wt_wdata_i,
    output wt_ack_o,
    output wt_err_o,
    output [`TK_ROW_DATA_W-1:0] wt_rdata_o,
    output [1:0] wt_status_o,
    output nn_valid_o,
    output [N_OUT-1:0] nn_spikes_o,
    output [`TK_NNF_W-1:0] nn_flags_o,
    output [N_OUT-1:0] out_invalid_o,
    output ecc_fault_o,
    output [`TK_SMALL_CNT_W-1:0] corrected_count_o,
    output [`TK_SMALL_CNT_W-1:0] uncorrectable_count_o,
    output heartbeat_o
);

  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam SW = `TK_TICK_W;
  localparam CW = `TK_SMALL_CNT_W;
  localparam EVT_W = 8;
  localparam N_L1 = N_CORES * N_NPC;
  localparam INIT_CYCLES = `TK_TICK + 4;
  localparam INIT_W = $clog2(INIT_CYCLES + 1);

  // Tick phases: row r is read at phase 4 + r, outputs leave at phase 12
  localparam [SW-1:0] PHASE_HELD_START = 6;
  localparam [SW-1:0] PHASE_HELD_COPY = 5;
  localparam [SW-1:0] PHASE_FLAGS_COPY = 6;
  localparam [SW-1:0] PHASE_FIRST_DEC = 7;
  localparam [SW-1:0] PHASE_LAST_DEC = 6;
  localparam [SW-1:0] PHASE_READ_CAPTURE = 7;
  localparam [SW-1:0] PHASE_UPDATE = 9;
  localparam [SW-1:0] PHASE_OUTPUT = 11;
  localparam [`TK_NNF_W-1:0] HELD_ONLY = 1 << `TK_NNF_HELD;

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

  // Take the layer-1 tick as soon as it is ready
  reg [N_L1-1:0] l1_spikes_reg;
  reg [`TK_NNF_W-1:0] l1_flags_reg;
  reg [`TK_NNF_W-1:0] tick_in_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_spikes_reg <= {N_L1{1'b0}};
      l1_flags_reg  <= {`TK_NNF_W{1'b0}};
    end else if (l1_valid_i) begin
      l1_spikes_reg <= l1_spikes_i;
      l1_flags_reg  <= l1_flags_i;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_in_flags_reg <= {`TK_NNF_W{1'b0}};
    end else if (schedule_reg == PHASE_FLAGS_COPY) begin
      tick_in_flags_reg <= l1_flags_reg;
    end
  end

  // Own held window, from the layer-1 handover to the update (20 cycles)
  wire own_held = hold_i || local_rst_i || settle_i || init || !in_step;
  wire clear = hold_i || flush_i || local_rst_i;
  reg  held_run_reg;
  reg  held_early_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      held_run_reg   <= 1'b1;
      held_early_reg <= 1'b1;
    end else begin
      if (schedule_reg == PHASE_HELD_START) begin
        held_run_reg <= own_held;
      end else begin
        held_run_reg <= held_run_reg || own_held;
      end
      if (schedule_reg == PHASE_HELD_COPY) begin
        held_early_reg <= held_run_reg || own_held;
      end
    end
  end

  wire tick_held = held_early_reg || held_run_reg || own_held || tick_in_flags_reg[`TK_NNF_HELD];

  // Host access
  wire host_go;
  wire [`TK_WADDR_IDX_W-1:0] host_idx;
  wire [`TK_WADDR_ROW_W-1:0] host_row;
  wire [CODE_W-1:0] host_code;
  wire [`TK_ROW_DATA_W-1:0] out_rd_data[0:N_OUT-1];
  wire [N_OUT-1:0] out_rd_single;
  wire [N_OUT-1:0] out_rd_double;
  reg [`TK_ROW_DATA_W-1:0] rd_data;
  reg rd_single;
  reg rd_double;
  integer r;

  // Select the addressed output neuron for a host read
  always @* begin
    rd_data   = {`TK_ROW_DATA_W{1'b0}};
    rd_single = 1'b0;
    rd_double = 1'b0;
    for (r = 0; r < N_OUT; r = r + 1) begin
      if (host_idx == r[`TK_WADDR_IDX_W-1:0]) begin
        rd_data   = out_rd_data[r];
        rd_single = out_rd_single[r];
        rd_double = out_rd_double[r];
      end
    end
  end

  tk_weight_port #(
      .LAYER      (1),
      .N_IDX      (N_OUT),
      .N_ROWS     (N_CORES),
      .SLOT_LSB   (0),
      .WRITE_PHASE(4),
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

  // Output neurons
  wire [N_OUT-1:0] out_spike;
  wire [N_OUT-1:0] out_invalid;
  wire [N_OUT-1:0] out_uncorr;
  wire [N_OUT-1:0] out_corrected;
  wire [N_OUT-1:0] out_new_mark;

  genvar n;

  generate
    for (n = 0; n < N_OUT; n = n + 1) begin : g_out
      tk_neuron_out #(
          .N_CORES(N_CORES),
          .N_NPC  (N_NPC)
      ) u_out (
          .clk             (clk),
          .rst_n           (rst_n),
          .local_rst_i     (local_rst_i),
          .init_i          (init),
          .phase_i         (schedule_reg),
          .clear_i         (clear),
          .held_i          (tick_held),
          .l1_spikes_i     (l1_spikes_reg),
          .cfg_threshold_i (cfg_threshold_i),
          .cfg_reset_i     (cfg_reset_i),
          .cfg_leak_i      (cfg_leak_i),
          .cfg_refractory_i(cfg_refractory_i),
          .host_go_i       (host_go && (host_idx == n)),
          .host_code_i     (host_code),
          .rd_data_o       (out_rd_data[n]),
          .rd_single_o     (out_rd_single[n]),
          .rd_double_o     (out_rd_double[n]),
          .spike_o         (out_spike[n]),
          .invalid_o       (out_invalid[n]),
          .uncorr_o        (out_uncorr[n]),
          .corrected_o     (out_corrected[n]),
          .new_mark_o      (out_new_mark[n])
      );
    end
  endgenerate

  // Uncorrectable rows read for the tick (decode phases 7 to 6)
  wire any_uncorr = |out_uncorr;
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

  // Tick flags at the update
  reg [`TK_NNF_W-1:0] tick_flags_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      tick_flags_reg <= {`TK_NNF_W{1'b0}};
    end else if (schedule_reg == PHASE_UPDATE) begin
      tick_flags_reg[`TK_NNF_OVERFLOW] <= tick_in_flags_reg[`TK_NNF_OVERFLOW];
      tick_flags_reg[`TK_NNF_UNCORR] <= tick_in_flags_reg[`TK_NNF_UNCORR] || tick_uncorr_reg;
      tick_flags_reg[`TK_NNF_INVALID] <= tick_in_flags_reg[`TK_NNF_INVALID] ||
          tick_uncorr_reg || (|out_invalid);
      tick_flags_reg[`TK_NNF_HELD] <= tick_held;
    end
  end

  // Hand over at the time base phase even when the sequencer is out of step, so that the
  // decision keeps its tick timing and sees the tick held
  wire output_slot = (timebase_i[SW-1:0] == PHASE_OUTPUT);

  // Hand over from tick 0 on, whose outputs leave in the fourth tick after reset
  wire past_first = (timebase_i[`TK_TIMEBASE_W-1:SW] >= 3);
  reg  primed_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      primed_reg <= 1'b0;
    end else if (output_slot && past_first) begin
      primed_reg <= 1'b1;
    end
  end

  // Beat at every update while in step, whether or not layer 1 has handed a tick over
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (phase == PHASE_UPDATE) && in_step;
    end
  end

  // Output register, valid in phase 12 (cycle 16k + 60)
  reg valid_reg;
  reg [N_OUT-1:0] spikes_reg;
  reg [`TK_NNF_W-1:0] flags_reg;
  reg [N_OUT-1:0] invalid_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      valid_reg   <= 1'b0;
      spikes_reg  <= {N_OUT{1'b0}};
      flags_reg   <= {`TK_NNF_W{1'b0}};
      invalid_reg <= {N_OUT{1'b0}};
    end else begin
      valid_reg   <= output_slot && (primed_reg || past_first);
      invalid_reg <= out_invalid;
      if (output_slot && !in_step) begin
        spikes_reg <= {N_OUT{1'b0}};
        flags_reg  <= tick_flags_reg | HELD_ONLY;
      end else if (output_slot) begin
        spikes_reg <= out_spike;
        flags_reg  <= tick_flags_reg;
      end
    end
  end

  // Error counters
  reg [CW-1:0] corrected_inc_reg;
  reg [CW-1:0] new_mark_inc_reg;
  integer k;

  reg [EVT_W-1:0] corrected_node[0:2*N_OUT-2];
  reg [EVT_W-1:0] new_mark_node[0:2*N_OUT-2];
  wire [CW-1:0] corrected_sum = {{(CW - EVT_W) {1'b0}}, corrected_node[0]};
  wire [CW-1:0] new_mark_sum = {{(CW - EVT_W) {1'b0}}, new_mark_node[0]};

  // Add the event counts as balanced trees
  always @* begin
    for (k = 0; k < N_OUT; k = k + 1) begin
      corrected_node[N_OUT-1+k] = {{(EVT_W - 1) {1'b0}}, out_corrected[k]};
      new_mark_node[N_OUT-1+k]  = {{(EVT_W - 1) {1'b0}}, out_new_mark[k]};
    end
    for (k = N_OUT - 2; k >= 0; k = k - 1) begin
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
      .d_i       (|out_new_mark),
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

  // Inputs not needed by the phase-driven schedule
  wire unused_inputs = &{1'b0, host_row};

  assign nn_valid_o = valid_reg;
  assign nn_spikes_o = spikes_reg;
  assign nn_flags_o = flags_reg;
  assign out_invalid_o = invalid_reg;
  assign ecc_fault_o = fault_reg;
  assign corrected_count_o = corrected_count;
  assign uncorrectable_count_o = uncorrectable_count;
  assign heartbeat_o = heartbeat_reg;

endmodule
