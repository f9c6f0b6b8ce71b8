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
    input pps_step,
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

  localparam CYC_W = `TK_TAG_CYC_W;
  localparam SEC_W = `TK_TAG_SEC_W;
  localparam [SEC_W-1:0] SECOND_STEP = 1;
  localparam [CYC_W-1:0] CYCLE_STEP = 1;
  localparam [CYC_W:0] COUNT_STEP = 1;

  wire [CYC_W-1:0] cycle_field = time_tag_o[CYC_W-1:0];
  wire [SEC_W-1:0] second_field = time_tag_o[`TK_TAG_W-1:CYC_W];

  // Follow the nominal that the time tag uses, three cycles behind the active set
  reg  [CYC_W-1:0] nominal_late;
  reg  [CYC_W-1:0] nominal_later;
  reg  [CYC_W-1:0] nominal_in_use;
  reg  [CYC_W-1:0] nominal_before;

  always @(posedge clk) begin
    if (!rst_n) begin
      nominal_late   <= `TK_DEF_TIME_NOMINAL;
      nominal_later  <= `TK_DEF_TIME_NOMINAL;
      nominal_in_use <= `TK_DEF_TIME_NOMINAL;
      nominal_before <= `TK_DEF_TIME_NOMINAL;
    end else begin
      nominal_late   <= cfg_time_nominal_i;
      nominal_later  <= nominal_late;
      nominal_in_use <= nominal_later;
      nominal_before <= nominal_in_use;
    end
  end

  // Keep the flywheel state of the cycle before
  reg run_before;
  reg flywheel_before;
  reg wrap_due;
  reg step_before;
  reg [SEC_W-1:0] second_before;
  reg [CYC_W-1:0] cycle_before;
  wire at_nominal = flywheel_o && cycle_field >= nominal_in_use;
  wire start_seen = run_before && flywheel_o && !flywheel_before;

  always @(posedge clk) begin
    run_before <= rst_n;
    flywheel_before <= rst_n && flywheel_o;
    wrap_due <= rst_n && at_nominal;
    step_before <= pps_step;
    second_before <= second_field;
    cycle_before <= cycle_field;
  end

  // A flywheel start from lock takes c - N from the count and the nominal of the
  // deciding cycle, even where a new nominal comes into use in the next one
  a_flywheel_start :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_seen |-> cycle_field == cycle_before + CYCLE_STEP - nominal_before);
  a_flywheel_start_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      start_seen |-> second_field == second_before + SECOND_STEP);

  // While it flywheels on, the cycle field counts up and wraps once it reaches N - 1 of
  // the cycle before, and only the wrap steps the second
  wire [CYC_W:0] before_count = {1'b0, cycle_before} + COUNT_STEP;
  wire wrap_before = before_count >= {1'b0, nominal_before};

  a_flywheel_step :
  assert property (@(posedge clk) disable iff (!rst_n)
      flywheel_o && flywheel_before |-> cycle_field == (wrap_before ? '0 : cycle_before + CYCLE_STEP));
  a_flywheel_step_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      flywheel_o && flywheel_before |-> second_field == second_before + (wrap_before ? SECOND_STEP : '0));

  // A flywheeling cycle field reaches the nominal only as the flywheel starts or
  // the nominal in use drops, because either can leave the count above it
  a_flywheel_cycle :
  assert property (@(posedge clk) disable iff (!rst_n)
      flywheel_o && flywheel_before && nominal_in_use >= nominal_before |-> !at_nominal);

  // A cycle field at or above the nominal wraps in the next cycle and steps the second,
  // unless a re-acquire with a pending mission time sets it
  a_flywheel_wrap :
  assert property (@(posedge clk) disable iff (!rst_n) wrap_due |-> cycle_field == '0);
  a_flywheel_second :
  assert property (@(posedge clk) disable iff (!rst_n)
      wrap_due && !step_before |-> second_field == second_before + SECOND_STEP);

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
    .pps_step            (pps_step),
    .decide_stb_i        (decide_stb_i),
    .decide_class_i      (decide_class_i),
    .snap_elapsed_o      (snap_elapsed_o),
    .snap_live_o         (snap_live_o),
    .snap_dead_o         (snap_dead_o),
    .tmr_mismatch_count_o(tmr_mismatch_count_o),
    .counted_mismatch    ((|mismatch) || beat_mismatch || seen_mismatch)
);
