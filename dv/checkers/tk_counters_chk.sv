// Tiaki-TRG counters checker

`include "tk_defs.vh"

module tk_counters_chk (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] elapsed,
    input [`TK_CYCLE_CNT_W-1:0] counted,
    input started,
    input [`TK_CYCLE_CNT_W-1:0] live,
    input [`TK_CYCLE_CNT_W-1:0] dead,
    input [`TK_TAG_W-1:0] time_tag_o,
    input [`TK_TAG_CYC_W-1:0] cfg_time_nominal_i,
    input [23:0] cfg_time_tolerance_i,
    input flywheel_o,
    input decide_stb_i,
    input [`TK_CLASS_W-1:0] decide_class_i,
    input [`TK_CYCLE_CNT_W-1:0] snap_elapsed_o,
    input [`TK_CYCLE_CNT_W-1:0] snap_live_o,
    input [`TK_CYCLE_CNT_W-1:0] snap_dead_o,
    input [`TK_CNT_W-1:0] tmr_mismatch_count_o,
    input counted_mismatch
);

  // Live plus dead equals the cycles counted in every cycle, which trail elapsed
  // by the cycle still in flight, and the snapshot sums exactly
  a_live_dead_sum :
  assert property (@(posedge clk) disable iff (!rst_n) live + dead == counted);
  a_counted :
  assert property (@(posedge clk) disable iff (!rst_n)
      counted[`TK_TIMEBASE_W-1:0] + `TK_TIMEBASE_W'(started) == elapsed);
  a_snap_sum :
  assert property (@(posedge clk) disable iff (!rst_n) snap_live_o + snap_dead_o == snap_elapsed_o);

  // Decisions come at least two cycles apart with a valid class
  a_decide_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stb_i |=> !decide_stb_i);
  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stb_i |-> decide_class_i < `TK_N_CLASSES);

  // A flywheeling second never runs past the nominal period
  a_flywheel_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flywheel_o |-> {1'b0, time_tag_o[`TK_TAG_CYC_W-1:0]} < {1'b0, cfg_time_nominal_i});

  // Count every cycle with a counter triplet or the counted flag in disagreement, two cycles later
  reg [1:0] run_age;
  reg [`TK_CNT_W-1:0] count_before;
  reg [1:0] counted_history;

  always @(posedge clk) begin
    if (!rst_n) run_age <= 2'd0;
    else if (run_age != 2'd3) run_age <= run_age + 2'd1;
    count_before <= tmr_mismatch_count_o;
    counted_history <= {counted_history[0], counted_mismatch};
  end

  a_mismatch_count :
  assert property (@(posedge clk) disable iff (!rst_n || run_age != 2'd3)
      tmr_mismatch_count_o == count_before + {{(`TK_CNT_W - 1) {1'b0}}, counted_history[1]});

endmodule

bind tk_counters tk_counters_chk u_tk_counters_chk (
    .clk                 (clk),
    .rst_n               (rst_n),
    .elapsed             (elapsed),
    .counted             (counted),
    .started             (started),
    .live                (live),
    .dead                (dead),
    .time_tag_o          (time_tag_o),
    .cfg_time_nominal_i  (cfg_time_nominal_i),
    .cfg_time_tolerance_i(cfg_time_tolerance_i),
    .flywheel_o          (flywheel_o),
    .decide_stb_i        (decide_stb_i),
    .decide_class_i      (decide_class_i),
    .snap_elapsed_o      (snap_elapsed_o),
    .snap_live_o         (snap_live_o),
    .snap_dead_o         (snap_dead_o),
    .tmr_mismatch_count_o(tmr_mismatch_count_o),
    .counted_mismatch    ((|mismatch) || beat_mismatch || seen_mismatch)
);
