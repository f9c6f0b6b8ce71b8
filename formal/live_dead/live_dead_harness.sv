// Livetime plus deadtime equals elapsed

`include "tk_defs.vh"

module live_dead_harness #(
    parameter N_ENG = `TK_N_ENG
) (
    input clk,
    input rst_n,
    input pps,
    input [31:0] mission_time,
    input mission_time_valid,
    input [`TK_TAG_CYC_W-1:0] time_nominal,
    input [23:0] time_tolerance,
    input [N_ENG*`TK_PRESCALE_W-1:0] prescale,
    input cycle_dead,
    input decide_stb,
    input [`TK_CLASS_W-1:0] decide_class,
    input [N_ENG-1:0] eng_fired,
    input [N_ENG-1:0] eng_passed,
    input [N_ENG-1:0] presc_step,
    input [8:0] spike_drop,
    input snapshot
);

  // Reset in the first cycle; later resets are free
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Keep the time tag settings in range and stable
  reg [`TK_TAG_CYC_W-1:0] nominal_reg;
  reg [23:0] tolerance_reg;

  always @(posedge clk) begin
    nominal_reg   <= time_nominal;
    tolerance_reg <= time_tolerance;
  end

  always @(*) begin
    assume (time_nominal >= 27'd1024);
    assume ({time_tolerance, 2'b00} < {1'b0, time_nominal});
    if (!first_reg) begin
      assume (time_nominal == nominal_reg);
      assume (time_tolerance == tolerance_reg);
    end
  end

  wire [`TK_TIMEBASE_W-1:0] timebase;
  wire [`TK_TAG_W-1:0] time_tag;
  wire flywheel;
  wire [`TK_CNT_W-1:0] event_number;
  wire [N_ENG-1:0] presc_pass;
  wire [`TK_CYCLE_CNT_W-1:0] snap_elapsed;
  wire [`TK_CYCLE_CNT_W-1:0] snap_live;
  wire [`TK_CYCLE_CNT_W-1:0] snap_dead;
  wire [`TK_TAG_W-1:0] snap_time;
  wire [`TK_N_CLASSES*`TK_CNT_W-1:0] class_counts;
  wire [N_ENG*`TK_CNT_W-1:0] eng_fired_counts;
  wire [N_ENG*`TK_CNT_W-1:0] eng_passed_counts;
  wire [N_ENG*`TK_PRESCALE_W-1:0] presc_counts;
  wire [`TK_CNT_W-1:0] spike_overflow_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_early_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_step_count;
  wire [`TK_CNT_W-1:0] tmr_mismatch_count;

  tk_counters #(
      .N_ENG(N_ENG)
  ) u_dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .pps_i                 (pps),
      .mission_time_i        (mission_time),
      .mission_time_valid_i  (mission_time_valid),
      .cfg_time_nominal_i    (time_nominal),
      .cfg_time_tolerance_i  (time_tolerance),
      .cfg_prescale_i        (prescale),
      .cycle_dead_i          (cycle_dead),
      .decide_stb_i          (decide_stb),
      .decide_class_i        (decide_class),
      .eng_fired_i           (eng_fired),
      .eng_passed_i          (eng_passed),
      .presc_step_i          (presc_step),
      .spike_drop_i          (spike_drop),
      .snapshot_i            (snapshot),
      .timebase_o            (timebase),
      .time_tag_o            (time_tag),
      .flywheel_o            (flywheel),
      .event_number_o        (event_number),
      .presc_pass_o          (presc_pass),
      .snap_elapsed_o        (snap_elapsed),
      .snap_live_o           (snap_live),
      .snap_dead_o           (snap_dead),
      .snap_time_o           (snap_time),
      .class_counts_o        (class_counts),
      .eng_fired_counts_o    (eng_fired_counts),
      .eng_passed_counts_o   (eng_passed_counts),
      .presc_counts_o        (presc_counts),
      .spike_overflow_count_o(spike_overflow_count),
      .pps_early_count_o     (pps_early_count),
      .pps_step_count_o      (pps_step_count),
      .tmr_mismatch_count_o  (tmr_mismatch_count)
  );

  // Count cycles since the reset ended
  reg [`TK_TIMEBASE_W-1:0] cycle_reg;

  always @(posedge clk) begin
    if (!rst_n) cycle_reg <= 0;
    else cycle_reg <= cycle_reg + 1'b1;
  end

  wire [`TK_CYCLE_CNT_W-1:0] sum = u_dut.live + u_dut.dead;
  wire [`TK_TIMEBASE_W-1:0] counted_sum = u_dut.counted[`TK_TIMEBASE_W-1:0] + `TK_TIMEBASE_W'(u_dut.started);
  wire [`TK_CYCLE_CNT_W-1:0] snap_sum = snap_live + snap_dead;

  // Sum the voted late counters in every cycle
  always @(posedge clk) begin
    if (rst_n) a_sum : assert (sum == u_dut.counted);
  end

  // Count every cycle but the one still in flight
  always @(posedge clk) begin
    if (rst_n) a_counted : assert (counted_sum == u_dut.elapsed);
  end

  // Sum every snapshot
  always @(posedge clk) begin
    if (rst_n) a_snap_sum : assert (snap_sum == snap_elapsed);
  end

  // Model LIVE and the snapshot cycle on the time base. cycle_dead gives the
  // state of the cycle before, from cycle 1 on.
  reg [`TK_TIMEBASE_W-1:0] live_model_reg;
  reg [`TK_TIMEBASE_W-1:0] snap_cycle_reg;
  reg [`TK_TIMEBASE_W-1:0] snap_live_reg;
  reg [1:0] snap_age_reg;
  reg started_model_reg;

  wire state_in = rst_n && started_model_reg;
  wire [`TK_TIMEBASE_W-1:0] live_now = live_model_reg + (state_in && !cycle_dead);

  always @(posedge clk) begin
    if (!rst_n) begin
      live_model_reg    <= 0;
      snap_age_reg      <= 0;
      started_model_reg <= 1'b0;
    end else begin
      live_model_reg    <= live_now;
      started_model_reg <= 1'b1;
      if (snapshot) begin
        snap_cycle_reg <= cycle_reg;
        snap_live_reg  <= live_now;
        snap_age_reg   <= 2'd1;
      end else if (snap_age_reg != 0 && snap_age_reg != 2'd3) begin
        snap_age_reg <= snap_age_reg + 1'b1;
      end
    end
  end

  // Keep the late live count equal to the model
  always @(posedge clk) begin
    if (rst_n) a_live_model : assert (u_dut.live[`TK_TIMEBASE_W-1:0] == live_model_reg);
    if (rst_n) a_started_model : assert (u_dut.started == started_model_reg);
  end

  // Read ELAPSED and LIVE of the snapshot cycle from two cycles after it on
  always @(posedge clk) begin
    if (rst_n && snap_age_reg >= 2'd2 && !snapshot) begin
      a_snap_elapsed : assert (snap_elapsed[`TK_TIMEBASE_W-1:0] == snap_cycle_reg);
      a_snap_live : assert (snap_live[`TK_TIMEBASE_W-1:0] == snap_live_reg);
    end
  end

  // Read the cycle number on the time base
  always @(posedge clk) begin
    if (rst_n) a_timebase : assert (timebase == cycle_reg);
  end

  // Keep the triplets in agreement without upsets
  always @(posedge clk) begin
    if (rst_n) a_no_mismatch : assert (tmr_mismatch_count == 0);
  end

endmodule
