// Tiaki-TRG hardened counters and time tag

`include "tk_defs.vh"

module tk_counters #(
    parameter N_ENG = `TK_N_ENG
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input pps_i,
    input [31:0] mission_time_i,
    input mission_time_valid_i,
    input [`TK_TAG_CYC_W-1:0] cfg_time_nominal_i,
    input [23:0] cfg_time_tolerance_i,
    input [N_ENG*`TK_PRESCALE_W-1:0] cfg_prescale_i,

    input cycle_dead_i,
    input decide_stb_i,
    input [`TK_CLASS_W-1:0] decide_class_i,
    input [N_ENG-1:0] eng_fired_i,
    input [N_ENG-1:0] eng_passed_i,
    input [N_ENG-1:0] presc_step_i,
    input [8:0] spike_drop_i,
    input snapshot_i,

    output [`TK_TIMEBASE_W-1:0] timebase_o,
    output [`TK_TAG_W-1:0] time_tag_o,
    output flywheel_o,
    output [`TK_CNT_W-1:0] event_number_o,
    output [N_ENG-1:0] presc_pass_o,
    output [`TK_CYCLE_CNT_W-1:0] snap_elapsed_o,
    output [`TK_CYCLE_CNT_W-1:0] snap_live_o,
    output [`TK_CYCLE_CNT_W-1:0] snap_dead_o,
    output [`TK_TAG_W-1:0] snap_time_o,
    output [`TK_N_CLASSES*`TK_CNT_W-1:0] class_counts_o,
    output [N_ENG*`TK_CNT_W-1:0] eng_fired_counts_o,
    output [N_ENG*`TK_CNT_W-1:0] eng_passed_counts_o,
    output [N_ENG*`TK_PRESCALE_W-1:0] presc_counts_o,
    output [`TK_CNT_W-1:0] spike_overflow_count_o,
    output [`TK_SMALL_CNT_W-1:0] pps_early_count_o,
    output [`TK_SMALL_CNT_W-1:0] pps_step_count_o,
    output [`TK_CNT_W-1:0] tmr_mismatch_count_o,
    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam CNT_W = `TK_CNT_W;
  localparam CYCLE_W = `TK_CYCLE_CNT_W;
  localparam PRESC_W = `TK_PRESCALE_W;
  localparam SMALL_W = `TK_SMALL_CNT_W;
  localparam N_CLASSES = `TK_N_CLASSES;

  // Collect one mismatch flag per triplet group
  localparam MM_CYCLE = 0;
  localparam MM_EVENT = 3;
  localparam MM_TIMETAG = 4;
  localparam MM_SNAP = 5;
  localparam MM_SMALL = 6;
  localparam MM_CLASS = 10;
  localparam MM_ENGINE = MM_CLASS + N_CLASSES;
  localparam MM_W = MM_ENGINE + 3 * N_ENG;

  wire [MM_W-1:0] mismatch;

  // Count the time base. The snapshot takes ELAPSED from the late count.
  wire [`TK_TIMEBASE_W-1:0] elapsed;
  wire elapsed_mismatch;

  tk_counters_count #(
      .WIDTH(`TK_TIMEBASE_W)
  ) u_elapsed (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (1'b1),
      .count_o   (elapsed),
      .mismatch_o(elapsed_mismatch)
  );

  assign timebase_o = elapsed;

  // Mark the cycles that carry a state. cycle_dead_i is the registered state
  // of the cycle before, so cycle 0 brings none.
  wire started;
  wire started_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_started (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (1'b1),
      .q_o       (started),
      .mismatch_o(started_mismatch)
  );

  // Count live, dead and all cycles one cycle late. During cycle n each holds
  // its count over cycles 0 to n - 2, so live + dead = counted, and counted +
  // started is ELAPSED.
  wire [CYCLE_W-1:0] counted;
  wire [CYCLE_W-1:0] live;
  wire [CYCLE_W-1:0] dead;
  wire counted_mismatch;

  tk_counters_count #(
      .WIDTH(CYCLE_W)
  ) u_counted (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (started),
      .count_o   (counted),
      .mismatch_o(counted_mismatch)
  );

  tk_counters_count #(
      .WIDTH(CYCLE_W)
  ) u_live (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (started && !cycle_dead_i),
      .count_o   (live),
      .mismatch_o(mismatch[MM_CYCLE+1])
  );

  tk_counters_count #(
      .WIDTH(CYCLE_W)
  ) u_dead (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (started && cycle_dead_i),
      .count_o   (dead),
      .mismatch_o(mismatch[MM_CYCLE+2])
  );

  assign mismatch[MM_CYCLE] = elapsed_mismatch | counted_mismatch | started_mismatch;

  // Count accepted decisions as the event number
  tk_counters_count #(
      .WIDTH(CNT_W)
  ) u_event_number (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (decide_stb_i && (decide_class_i == `TK_CLASS_ACCEPTED)),
      .count_o   (event_number_o),
      .mismatch_o(mismatch[MM_EVENT])
  );

  // Keep the time tag
  wire pps_early;
  wire pps_step;
  wire timetag_legal;

  tk_timetag u_timetag (
      .clk                 (clk),
      .rst_n               (rst_n),
      .local_rst_i         (local_rst_i),
      .pps_i               (pps_i),
      .mission_time_i      (mission_time_i[`TK_TAG_SEC_W-1:0]),
      .mission_time_valid_i(mission_time_valid_i),
      .cfg_nominal_i       (cfg_time_nominal_i),
      .cfg_tolerance_i     (cfg_time_tolerance_i),
      .time_tag_o          (time_tag_o),
      .flywheel_o          (flywheel_o),
      .early_o             (pps_early),
      .step_o              (pps_step),
      .legal_o             (timetag_legal),
      .mismatch_o          (mismatch[MM_TIMETAG])
  );

  // Capture the time tag in the snapshot cycle
  wire snap_time_mismatch;

  tk_tmr_reg #(
      .WIDTH(`TK_TAG_W)
  ) u_snap_time (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (snapshot_i),
      .d_i       (time_tag_o),
      .q_o       (snap_time_o),
      .mismatch_o(snap_time_mismatch)
  );

  // Capture the cycle counts in the next cycle, when the late counters hold
  // the counts of the snapshot cycle. Reads come at least three cycles after
  // CNT_SNAP, so the later load is never seen.
  wire snapshot_late;
  wire snapshot_late_mismatch;
  wire snap_cycles_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_snapshot_late (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (snapshot_i),
      .q_o       (snapshot_late),
      .mismatch_o(snapshot_late_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(3 * CYCLE_W)
  ) u_snapshot (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (snapshot_late),
      .d_i       ({counted, live, dead}),
      .q_o       ({snap_elapsed_o, snap_live_o, snap_dead_o}),
      .mismatch_o(snap_cycles_mismatch)
  );

  assign mismatch[MM_SNAP] = snap_time_mismatch | snap_cycles_mismatch | snapshot_late_mismatch;

  // Count spike overflow and PPS events
  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(9)
  ) u_spike_overflow (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (spike_drop_i),
      .count_o   (spike_overflow_count_o),
      .mismatch_o(mismatch[MM_SMALL])
  );

  tk_counters_count #(
      .WIDTH(SMALL_W)
  ) u_pps_early (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (pps_early),
      .count_o   (pps_early_count_o),
      .mismatch_o(mismatch[MM_SMALL+1])
  );

  tk_counters_count #(
      .WIDTH(SMALL_W)
  ) u_pps_step (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (pps_step),
      .count_o   (pps_step_count_o),
      .mismatch_o(mismatch[MM_SMALL+2])
  );

  // Count cycles with any disagreeing triplet, one cycle later to keep the OR tree off the adder.
  // The flag is a triplet whose own disagreement joins the next flag, so an upset of one copy
  // counts once in TMR_MISMATCH as in UPSET_COUNT, and never hides a real disagreement.
  wire mismatch_seen_reg;
  wire seen_mismatch;
  wire beat_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mismatch_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ((|mismatch) || beat_mismatch || seen_mismatch),
      .q_o       (mismatch_seen_reg),
      .mismatch_o(seen_mismatch)
  );

  tk_counters_count #(
      .WIDTH(CNT_W)
  ) u_tmr_mismatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (mismatch_seen_reg),
      .count_o   (tmr_mismatch_count_o),
      .mismatch_o(mismatch[MM_SMALL+3])
  );

  // Count the decision classes
  genvar index;

  generate
    for (index = 0; index < N_CLASSES; index = index + 1) begin : g_class
      tk_counters_count #(
          .WIDTH(CNT_W)
      ) u_class (
          .clk       (clk),
          .rst_n     (rst_n),
          .inc_i     (decide_stb_i && (decide_class_i == index)),
          .count_o   (class_counts_o[index*CNT_W+:CNT_W]),
          .mismatch_o(mismatch[MM_CLASS+index])
      );
    end
  endgenerate

  // Count engine fired, passed and prescale steps
  generate
    for (index = 0; index < N_ENG; index = index + 1) begin : g_engine
      wire [PRESC_W-1:0] presc_count;
      wire [PRESC_W-1:0] presc_limit;
      wire presc_step;

      tk_counters_count #(
          .WIDTH(CNT_W)
      ) u_fired (
          .clk       (clk),
          .rst_n     (rst_n),
          .inc_i     (decide_stb_i && eng_fired_i[index]),
          .count_o   (eng_fired_counts_o[index*CNT_W+:CNT_W]),
          .mismatch_o(mismatch[MM_ENGINE+3*index])
      );

      tk_counters_count #(
          .WIDTH(CNT_W)
      ) u_passed (
          .clk       (clk),
          .rst_n     (rst_n),
          .inc_i     (decide_stb_i && eng_passed_i[index]),
          .count_o   (eng_passed_counts_o[index*CNT_W+:CNT_W]),
          .mismatch_o(mismatch[MM_ENGINE+3*index+1])
      );

      assign presc_limit = cfg_prescale_i[index*PRESC_W+:PRESC_W];
      assign presc_step  = decide_stb_i && presc_step_i[index];

      tk_tmr_reg #(
          .WIDTH(PRESC_W)
      ) u_prescale (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (presc_step),
          .d_i       ((presc_count >= presc_limit) ? {PRESC_W{1'b0}} : presc_count + 1'b1),
          .q_o       (presc_count),
          .mismatch_o(mismatch[MM_ENGINE+3*index+2])
      );

      assign presc_counts_o[index*PRESC_W+:PRESC_W] = presc_count;
      assign presc_pass_o[index] = presc_count == {PRESC_W{1'b0}};
    end
  endgenerate

  // Beat while the time tag steps and its PPS control is legal. A missing or
  // early PPS is legal, so the unit beats every cycle.
  tk_tmr_reg #(
      .WIDTH(1)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (timetag_legal),
      .q_o       (heartbeat_o),
      .mismatch_o(beat_mismatch)
  );

  wire unused_mission = ^mission_time_i[31:`TK_TAG_SEC_W];

  assign tmr_mismatch_o = (|mismatch) | beat_mismatch | seen_mismatch;

endmodule
