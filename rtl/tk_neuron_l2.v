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
    output heartbeat_o,
    output tmr_mismatch_o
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

  // Take the layer-1 tick as soon as it is ready
  reg [N_L1-1:0] l1_spikes_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      l1_spikes_reg <= {N_L1{1'b0}};
    end else if (l1_valid_i) begin
      l1_spikes_reg <= l1_spikes_i;
    end
  end

  // Per-tick flags, triplicated, because an upset would flag a good tick
  wire [`TK_NNF_W-1:0] l1_flags_reg;
  wire [`TK_NNF_W-1:0] tick_in_flags_reg;
  wire in_flags_mismatch;
  wire tick_in_mismatch;

  tk_tmr_reg #(
      .WIDTH(`TK_NNF_W)
  ) u_in_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (l1_valid_i),
      .d_i       (l1_flags_i),
      .q_o       (l1_flags_reg),
      .mismatch_o(in_flags_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_NNF_W)
  ) u_tick_in_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (schedule_reg == PHASE_FLAGS_COPY),
      .d_i       (l1_flags_reg),
      .q_o       (tick_in_flags_reg),
      .mismatch_o(tick_in_mismatch)
  );

  // Own held window, from the layer-1 handover to the update (20 cycles). A flush in it holds
  // the tick, whose input was built under the old set.
  wire own_held = hold_i || local_rst_i || settle_i || init || !in_step || flush_i;
  wire clear = hold_i || flush_i || local_rst_i;
  wire held_run_reg;
  wire held_early_reg;
  wire held_run_next = (schedule_reg == PHASE_HELD_START) ? own_held : (held_run_reg || own_held);
  wire held_early_next = (schedule_reg == PHASE_HELD_COPY) ? (held_run_reg || own_held) :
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

  wire tick_held = held_early_reg || held_run_reg || own_held || tick_in_flags_reg[`TK_NNF_HELD];

  // Host access
  wire host_go;
  wire [`TK_WADDR_IDX_W-1:0] host_idx;
  wire [`TK_WADDR_ROW_W-1:0] host_row;
  wire [CODE_W-1:0] host_code;
  wire [CODE_W-1:0] out_rd_code[0:N_OUT-1];
  wire [N_OUT-1:0] out_rd_single;
  wire [N_OUT-1:0] out_rd_double;
  reg [CODE_W-1:0] rd_code;
  reg rd_single;
  reg rd_double;
  wire port_mismatch;
  integer r;

  // Select the addressed output neuron for a host read
  always @* begin
    rd_code   = {CODE_W{1'b0}};
    rd_single = 1'b0;
    rd_double = 1'b0;
    for (r = 0; r < N_OUT; r = r + 1) begin
      if (host_idx == r[`TK_WADDR_IDX_W-1:0]) begin
        rd_code   = out_rd_code[r];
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
      .rd_code_i  (rd_code),
      .rd_single_i(rd_single),
      .rd_double_i(rd_double),
      .mismatch_o (port_mismatch)
  );

  // Output neurons
  wire [N_OUT-1:0] out_spike;
  wire [N_OUT-1:0] out_invalid;
  wire [N_OUT-1:0] out_uncorr;
  wire [N_OUT-1:0] out_corrected;
  wire [N_OUT-1:0] out_new_mark;
  wire [N_OUT-1:0] out_mismatch;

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
          .phase_next_i    (phase_next),
          .clear_i         (clear),
          .held_i          (tick_held),
          .l1_spikes_i     (l1_spikes_reg),
          .cfg_threshold_i (cfg_threshold_i),
          .cfg_reset_i     (cfg_reset_i),
          .cfg_leak_i      (cfg_leak_i),
          .cfg_refractory_i(cfg_refractory_i),
          .host_go_i       (host_go && (host_idx == n)),
          .host_code_i     (host_code),
          .rd_code_o       (out_rd_code[n]),
          .rd_single_o     (out_rd_single[n]),
          .rd_double_o     (out_rd_double[n]),
          .spike_o         (out_spike[n]),
          .invalid_o       (out_invalid[n]),
          .uncorr_o        (out_uncorr[n]),
          .corrected_o     (out_corrected[n]),
          .new_mark_o      (out_new_mark[n]),
          .mismatch_o      (out_mismatch[n])
      );
    end
  endgenerate

  // Uncorrectable rows read for the tick (decode phases 7 to 6)
  wire any_uncorr = |out_uncorr;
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

  // Tick flags at the update
  wire [`TK_NNF_W-1:0] tick_flags_reg;
  reg [`TK_NNF_W-1:0] tick_flags_next;
  wire tick_flags_mismatch;

  always @* begin
    tick_flags_next = {`TK_NNF_W{1'b0}};
    tick_flags_next[`TK_NNF_OVERFLOW] = tick_in_flags_reg[`TK_NNF_OVERFLOW];
    tick_flags_next[`TK_NNF_UNCORR] = tick_in_flags_reg[`TK_NNF_UNCORR] || tick_uncorr_reg;
    tick_flags_next[`TK_NNF_INVALID] = tick_in_flags_reg[`TK_NNF_INVALID] || tick_uncorr_reg ||
        (|out_invalid);
    tick_flags_next[`TK_NNF_HELD] = tick_held;
  end

  tk_tmr_reg #(
      .WIDTH(`TK_NNF_W)
  ) u_tick_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (schedule_reg == PHASE_UPDATE),
      .d_i       (tick_flags_next),
      .q_o       (tick_flags_reg),
      .mismatch_o(tick_flags_mismatch)
  );

  // Hand over at the time base phase even when the sequencer is out of step, so that the
  // decision keeps its tick timing and sees the tick held
  wire output_slot = (timebase_i[SW-1:0] == PHASE_OUTPUT);

  // Hand over from tick 0 on, whose outputs leave in the fourth tick after reset
  wire past_first = (timebase_i[`TK_TIMEBASE_W-1:SW] >= 3);
  wire primed_reg;
  wire primed_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_primed (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (output_slot && past_first),
      .d_i       (1'b1),
      .q_o       (primed_reg),
      .mismatch_o(primed_mismatch)
  );

  // Beat at every update while in step, whether or not layer 1 has handed a tick over
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (phase == PHASE_UPDATE) && in_step;
    end
  end

  // Output register, valid in phase 12 (cycle 16k + 60), with the valid strobe and flags
  // triplicated
  wire valid_reg;
  reg [N_OUT-1:0] spikes_reg;
  wire [`TK_NNF_W-1:0] flags_reg;
  wire output_mismatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      spikes_reg <= {N_OUT{1'b0}};
    end else if (output_slot && !in_step) begin
      spikes_reg <= {N_OUT{1'b0}};
    end else if (output_slot) begin
      spikes_reg <= out_spike;
    end
  end

  // Triplicate the NN_INVALID flags, because a host read takes them as they stand
  wire [N_OUT-1:0] invalid_reg;
  wire invalid_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_OUT)
  ) u_invalid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (out_invalid),
      .q_o       (invalid_reg),
      .mismatch_o(invalid_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(1 + `TK_NNF_W)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        output_slot && (primed_reg || past_first),
        !output_slot ? flags_reg : (tick_flags_reg | (in_step ? {`TK_NNF_W{1'b0}} : HELD_ONLY))
      }),
      .q_o({valid_reg, flags_reg}),
      .mismatch_o(output_mismatch)
  );

  // Error counters
  wire [CW-1:0] corrected_inc_reg;
  wire [CW-1:0] new_mark_inc_reg;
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
      .d_i       (|out_new_mark),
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

  // Inputs not needed by the phase-driven schedule
  wire unused_inputs = &{1'b0, host_row};

  // Gather the triplet mismatches of the layer. The gathering register is a triplet
  // too, so an upset in it is counted once like any other.
  wire any_mismatch = phase_mismatch || schedule_mismatch || init_mismatch || in_flags_mismatch ||
      tick_in_mismatch || held_mismatch || port_mismatch || (|out_mismatch) || uncorr_mismatch ||
      tick_flags_mismatch || primed_mismatch || output_mismatch || increment_mismatch ||
      fault_mismatch || corrected_mismatch || uncorrectable_mismatch || invalid_mismatch;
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

  assign nn_valid_o = valid_reg;
  assign nn_spikes_o = spikes_reg;
  assign nn_flags_o = flags_reg;
  assign out_invalid_o = invalid_reg;
  assign ecc_fault_o = fault_reg;
  assign corrected_count_o = corrected_count;
  assign uncorrectable_count_o = uncorrectable_count;
  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = tmr_mismatch_reg;

endmodule
