// Heartbeat triplet upsets against TMR_MISMATCH

`include "tk_defs.vh"

module tb_counters_beat;

  localparam N_ENG = `TK_N_ENG;
  localparam CNT_W = `TK_CNT_W;

  // A disagreement in cycle n counts from the value read in cycle n + 2
  localparam COUNT_LAG = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;

  wire [`TK_TIMEBASE_W-1:0] timebase;
  wire [`TK_TAG_W-1:0] time_tag;
  wire flywheel;
  wire [CNT_W-1:0] event_number;
  wire [N_ENG-1:0] presc_pass;
  wire [`TK_CYCLE_CNT_W-1:0] snap_elapsed;
  wire [`TK_CYCLE_CNT_W-1:0] snap_live;
  wire [`TK_CYCLE_CNT_W-1:0] snap_dead;
  wire [`TK_TAG_W-1:0] snap_time;
  wire [`TK_N_CLASSES*CNT_W-1:0] class_counts;
  wire [N_ENG*CNT_W-1:0] fired_counts;
  wire [N_ENG*CNT_W-1:0] passed_counts;
  wire [N_ENG*`TK_PRESCALE_W-1:0] presc_counts;
  wire [CNT_W-1:0] spike_overflow_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_early_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_step_count;
  wire [CNT_W-1:0] tmr_mismatch_count;
  wire heartbeat;
  wire tmr_mismatch;

  always #5 clk = ~clk;

  tk_counters #(
      .N_ENG(N_ENG)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .local_rst_i           (1'b0),
      .pps_i                 (1'b0),
      .mission_time_i        (32'd0),
      .mission_time_valid_i  (1'b0),
      .cfg_time_nominal_i    (27'd96000000),
      .cfg_time_tolerance_i  (24'd100),
      .cfg_prescale_i        ({N_ENG * `TK_PRESCALE_W{1'b0}}),
      .cycle_dead_i          (1'b0),
      .decide_stb_i          (1'b0),
      .decide_class_i        ({`TK_CLASS_W{1'b0}}),
      .eng_fired_i           ({N_ENG{1'b0}}),
      .eng_passed_i          ({N_ENG{1'b0}}),
      .presc_step_i          ({N_ENG{1'b0}}),
      .spike_drop_i          (9'd0),
      .snapshot_i            (1'b0),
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
      .eng_fired_counts_o    (fired_counts),
      .eng_passed_counts_o   (passed_counts),
      .presc_counts_o        (presc_counts),
      .spike_overflow_count_o(spike_overflow_count),
      .pps_early_count_o     (pps_early_count),
      .pps_step_count_o      (pps_step_count),
      .tmr_mismatch_count_o  (tmr_mismatch_count),
      .heartbeat_o           (heartbeat),
      .tmr_mismatch_o        (tmr_mismatch)
  );

  int errors = 0;
  int cycle = 0;
  int high_cycles[$];

  // Record the cycles with a disagreement that the unit reports
  always @(posedge clk) begin
    if (rst_n) begin
      if (tmr_mismatch) high_cycles.push_back(cycle);
      cycle <= cycle + 1;
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic flip_beat(int copy);
    case (copy)
      0: dut.u_beat.copy0_reg = ~dut.u_beat.copy0_reg;
      1: dut.u_beat.copy1_reg = ~dut.u_beat.copy1_reg;
      default: dut.u_beat.copy2_reg = ~dut.u_beat.copy2_reg;
    endcase
  endtask

  task automatic flip_event_number(int copy);
    case (copy)
      0: dut.u_event_number.u_count.copy0_reg[5] = ~dut.u_event_number.u_count.copy0_reg[5];
      1: dut.u_event_number.u_count.copy1_reg[5] = ~dut.u_event_number.u_count.copy1_reg[5];
      default: dut.u_event_number.u_count.copy2_reg[5] = ~dut.u_event_number.u_count.copy2_reg[5];
    endcase
  endtask

  // Upset the heartbeat alone (spacing below 0), or with the event number the given number of
  // cycles later. TMR_MISMATCH must grow by one for each cycle with a disagreement, from the
  // second cycle after it on.
  task automatic run_case(string label, int spacing);
    int count_before;
    int expected;
    int first;
    repeat (3) @(negedge clk);
    count_before = int'(tmr_mismatch_count);
    first = cycle;
    flip_beat(first % 3);
    expected = 1;
    if (spacing >= 0) begin
      repeat (spacing) @(negedge clk);
      flip_event_number((first + 1) % 3);
      expected = (spacing == 0) ? 1 : 2;
    end
    repeat (COUNT_LAG + 2) @(negedge clk);
    $display("counters_beat_upset: %s: TMR_MISMATCH grew by %0d, expected %0d", label,
             int'(tmr_mismatch_count) - count_before, expected);
    if (int'(tmr_mismatch_count) - count_before != expected) begin
      fail($sformatf(
           "%s: TMR_MISMATCH grew by %0d, expected %0d",
           label,
           int'(tmr_mismatch_count) - count_before,
           expected
           ));
    end
    if (heartbeat !== 1'b1) fail($sformatf("%s: heartbeat lost", label));
  endtask

  initial begin
    $display("counters_beat_upset: heartbeat triplet upsets");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    repeat (20) @(negedge clk);
    if (tmr_mismatch_count !== '0) fail("TMR_MISMATCH not zero before any upset");
    if (heartbeat !== 1'b1) fail("no heartbeat in a legal state");

    // The reported disagreement must be exactly one cycle long for each lone upset
    high_cycles.delete();
    run_case("heartbeat alone", -1);
    if (high_cycles.size() != 1)
      fail($sformatf("mismatch flag high in %0d cycles, not 1", high_cycles.size()));
    run_case("heartbeat and event number in one cycle", 0);
    run_case("heartbeat and event number in adjacent cycles", 1);
    run_case("heartbeat and event number two cycles apart", 2);
    for (int k = 0; k < 8; k++) run_case($sformatf("heartbeat alone, copy %0d", k % 3), -1);

    if (errors == 0) begin
      $display("PASS counters_beat_upset");
    end else begin
      $display("FAIL counters_beat_upset: %0d errors", errors);
    end
    $finish;
  end

endmodule
