// Tiaki-TRG proof properties for simulation

`include "tk_defs.vh"

// Decision timing and in-flight queue
module tk_props_trigger_chk (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input evt_valid_i,
    input [7:0] evt_t0_i,
    input [`TK_LAT_W-1:0] cfg_latency_i,
    input decide_stb_o,
    input flight_full
);

  // Check only after a reset, so a random start is not reported. The reset terms are
  // sampled with the property, because a reset of one cycle ends at the edge it is
  // checked on.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checking = rst_n && reset_seen_reg;

  // Mark the due cycle of each event by the low byte of t0 + L. An event waits fewer than
  // 256 cycles, so marks never alias.
  reg [255:0] due_reg;
  wire [7:0] due_slot = evt_t0_i + cfg_latency_i;
  wire [7:0] now_slot = timebase_i[7:0];
  wire due_now = due_reg[now_slot];

  always @(posedge clk) begin
    if (!rst_n) begin
      due_reg <= 256'd0;
    end else begin
      due_reg[now_slot] <= 1'b0;
      if (evt_valid_i) due_reg[due_slot] <= 1'b1;
    end
  end

  // Decide exactly at t0 + L and never otherwise
  p_decide_on_time :
  assert property (@(posedge clk) checking |-> decide_stb_o == due_now)
  else
    $error(
        "%m: decision strobe %0b at time base %0d, expected %0b", decide_stb_o, timebase_i, due_now
    );

  // Never fill the in-flight queue
  p_flight_not_full :
  assert property (@(posedge clk) checking |-> !flight_full)
  else $error("%m: in-flight queue full");

endmodule

// Voter under a single upset
module tk_props_tmr_chk #(
    parameter WIDTH = 1
) (
    input clk,
    input rst_n,
    input [WIDTH-1:0] q_o,
    input mismatch_o,
    input [WIDTH-1:0] copy0_reg,
    input [WIDTH-1:0] copy1_reg,
    input [WIDTH-1:0] copy2_reg
);

  // Check only after a reset, so a random start is not reported. The reset terms are
  // sampled with the property, because a reset of one cycle ends at the edge it is
  // checked on.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checking = rst_n && reset_seen_reg;

  wire copies_differ = copy0_reg != copy1_reg || copy0_reg != copy2_reg;

  wire [WIDTH-1:0] majority = (copy0_reg & copy1_reg) | (copy0_reg & copy2_reg) |
      (copy1_reg & copy2_reg);

  // Output the bitwise majority of the copies
  p_majority :
  assert property (@(posedge clk) checking |-> q_o == majority)
  else $error("%m: voted value %0h, majority %0h", q_o, majority);

  // Agree again one edge after an upset
  p_repair :
  assert property (@(posedge clk) checking && copies_differ |=> !copies_differ)
  else $error("%m: copies still differ one edge after an upset");

  // Flag exactly the corrupted cycles
  p_flag :
  assert property (@(posedge clk) checking |-> mismatch_o == copies_differ)
  else $error("%m: mismatch flag %0b with copies differing %0b", mismatch_o, copies_differ);

endmodule

// Livetime plus deadtime equals elapsed
module tk_props_counters_chk (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] elapsed,
    input [`TK_CYCLE_CNT_W-1:0] counted,
    input started,
    input [`TK_CYCLE_CNT_W-1:0] live,
    input [`TK_CYCLE_CNT_W-1:0] dead,
    input [`TK_CYCLE_CNT_W-1:0] snap_elapsed_o,
    input [`TK_CYCLE_CNT_W-1:0] snap_live_o,
    input [`TK_CYCLE_CNT_W-1:0] snap_dead_o
);

  // Check only after a reset, so a random start is not reported. The reset terms are
  // sampled with the property, because a reset of one cycle ends at the edge it is
  // checked on.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checking = rst_n && reset_seen_reg;

  wire [`TK_CYCLE_CNT_W-1:0] sum = live + dead;
  wire [`TK_TIMEBASE_W-1:0] counted_sum = counted[`TK_TIMEBASE_W-1:0] + `TK_TIMEBASE_W'(started);
  wire [`TK_CYCLE_CNT_W-1:0] snap_sum = snap_live_o + snap_dead_o;

  // Sum the voted late counters in every cycle, and count every cycle but the
  // last on the time base
  p_sum :
  assert property (@(posedge clk) checking |-> sum == counted)
  else $error("%m: LIVE + DEAD = %0d, counted = %0d", sum, counted);
  p_counted :
  assert property (@(posedge clk) checking |-> counted_sum == elapsed)
  else $error("%m: counted + started = %0d, ELAPSED = %0d", counted_sum, elapsed);

  // Sum every snapshot
  p_snap_sum :
  assert property (@(posedge clk) checking |-> snap_sum == snap_elapsed_o)
  else $error("%m: snapshot LIVE + DEAD = %0d, ELAPSED = %0d", snap_sum, snap_elapsed_o);

endmodule

// Active set changes only in the copy step
module tk_props_cfg_chk #(
    parameter ACTIVE_W = 1
) (
    input clk,
    input rst_n,
    input [ACTIVE_W-1:0] active_set,
    input commit_inhibit_o,
    input window_busy_i,
    input events_in_flight_i
);

  // Check only after a reset, so a random start is not reported. The reset terms are
  // sampled with the property, because a reset of one cycle ends at the edge it is
  // checked on.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checking = rst_n && reset_seen_reg;

  reg [ACTIVE_W-1:0] active_reg;
  reg copy_ok_reg;
  reg out_of_reset_reg;

  always @(posedge clk) begin
    active_reg <= active_set;
    copy_ok_reg <= commit_inhibit_o && !window_busy_i && !events_in_flight_i;
    out_of_reset_reg <= rst_n;
  end

  // Change the active set only inhibited, drained and still inhibited
  p_atomic :
  assert property (@(posedge clk) checking && out_of_reset_reg &&
      active_set != active_reg |-> copy_ok_reg && commit_inhibit_o)
  else $error("%m: active set changed outside the copy step");

endmodule

// Watchdog resets a silent unit on time
module tk_props_watch_chk (
    input clk,
    input rst_n,
    input heartbeat_i,
    input [`TK_WD_TIMEOUT_W-1:0] cfg_timeout_i,
    input unit_rst_o,
    input unit_settle_o
);

  localparam TW = `TK_WD_TIMEOUT_W;
  localparam QUIET_W = TW + 1;
  localparam SINCE_W = 8;
  localparam [SINCE_W-1:0] RESET_CYCLES = `TK_LOCAL_RST_CYCLES;
  localparam [SINCE_W-1:0] SETTLE_END = `TK_LOCAL_RST_CYCLES + `TK_SETTLE;

  // Check only after a reset, so a random start is not reported. The reset terms are
  // sampled with the property, because a reset of one cycle ends at the edge it is
  // checked on.
  reg reset_seen_reg;

  initial reset_seen_reg = 1'b0;

  always @(posedge clk) begin
    if (!rst_n) reset_seen_reg <= 1'b1;
  end

  wire checking = rst_n && reset_seen_reg;

  // Count cycles since the last beat or settle cycle
  reg [QUIET_W-1:0] quiet_reg;
  wire [QUIET_W-1:0] limit = {1'b0, cfg_timeout_i} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || heartbeat_i || unit_settle_o) quiet_reg <= 1;
    else if (quiet_reg != {QUIET_W{1'b1}}) quiet_reg <= quiet_reg + 1'b1;
  end

  // Count cycles since the local reset began
  reg rst_last_reg;
  reg rst_started_reg;
  reg [SINCE_W-1:0] since_reg;
  wire rst_rise = unit_rst_o && !rst_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_last_reg <= 1'b0;
      rst_started_reg <= 1'b0;
      since_reg <= 0;
    end else begin
      rst_last_reg <= unit_rst_o;
      if (rst_rise) begin
        rst_started_reg <= 1'b1;
        since_reg <= 1;
      end else if (since_reg != {SINCE_W{1'b1}}) begin
        since_reg <= since_reg + 1'b1;
      end
    end
  end

  // Compare with the timeout only while it has been steady for two cycles, because a new
  // value takes effect a cycle after it is written. A timeout of 0 acts as 1.
  reg [TW-1:0] timeout_past_reg;
  reg [TW-1:0] timeout_past2_reg;

  always @(posedge clk) begin
    timeout_past_reg  <= cfg_timeout_i;
    timeout_past2_reg <= timeout_past_reg;
  end

  wire timeout_steady = cfg_timeout_i != 0 && cfg_timeout_i == timeout_past_reg &&
      cfg_timeout_i == timeout_past2_reg;

  // Start the local reset T + 1 cycles after the last beat
  p_reset_on_time :
  assert property (@(posedge clk) checking && timeout_steady |-> rst_rise == (quiet_reg >= limit))
  else
    $error(
        "%m: reset start %0b after %0d quiet cycles, timeout %0d",
        rst_rise,
        quiet_reg,
        cfg_timeout_i
    );

  // Hold the reset 16 cycles and the settle time 144 cycles from the first reset cycle
  p_reset_length :
  assert property (@(posedge clk) checking |->
      unit_rst_o == (rst_rise || (rst_started_reg && since_reg < RESET_CYCLES)))
  else $error("%m: local reset %0b, %0d cycles after it began", unit_rst_o, since_reg);

  p_settle_length :
  assert property (@(posedge clk) checking |->
      unit_settle_o == (rst_rise || (rst_started_reg && since_reg < SETTLE_END)))
  else $error("%m: settle %0b, %0d cycles after the reset began", unit_settle_o, since_reg);

  // Hold the unit in reset only inside its settle time
  p_rst_in_settle :
  assert property (@(posedge clk) checking && unit_rst_o |-> unit_settle_o)
  else $error("%m: local reset outside its settle time");

endmodule

bind tk_trigger tk_props_trigger_chk u_tk_props_trigger_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .timebase_i   (timebase_i),
    .evt_valid_i  (evt_valid_i),
    .evt_t0_i     (evt_t0_i[7:0]),
    .cfg_latency_i(cfg_latency_i),
    .decide_stb_o (decide_stb_o),
    .flight_full  (flight_full)
);

bind tk_tmr_reg tk_props_tmr_chk #(
    .WIDTH(WIDTH)
) u_tk_props_tmr_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .q_o       (q_o),
    .mismatch_o(mismatch_o),
    .copy0_reg (copy0_reg),
    .copy1_reg (copy1_reg),
    .copy2_reg (copy2_reg)
);

bind tk_counters tk_props_counters_chk u_tk_props_counters_chk (
    .clk           (clk),
    .rst_n         (rst_n),
    .elapsed       (elapsed),
    .counted       (counted),
    .started       (started),
    .live          (live),
    .dead          (dead),
    .snap_elapsed_o(snap_elapsed_o),
    .snap_live_o   (snap_live_o),
    .snap_dead_o   (snap_dead_o)
);

// List the active configuration outputs once, for the width and for the port
`define TK_PROPS_ACTIVE_SET \
  { \
    cfg_mode_o, \
    cfg_latency_o, \
    cfg_window_o, \
    cfg_acd_stretch_o, \
    cfg_tkr_stretch_o, \
    cfg_cal_stretch_o, \
    cfg_ab_window_o, \
    cfg_merge_or_o, \
    cfg_policy_o, \
    cfg_cal_period_o, \
    cfg_pattern_mask_o, \
    cfg_time_nominal_o, \
    cfg_time_tolerance_o, \
    cfg_hm_window_o, \
    cfg_hm_hot_on_o, \
    cfg_hm_hot_off_o, \
    cfg_hm_dead_on_o, \
    cfg_hm_dead_off_o, \
    cfg_hm_stuck_o, \
    cfg_automask_en_o, \
    cfg_wd_limit_o, \
    cfg_wd_window_o, \
    cfg_wd_timeout_o, \
    cfg_cal_low_o, \
    cfg_cal_high_o, \
    cfg_opener_en_o, \
    cfg_eng_enable_o, \
    cfg_deadtime_o, \
    cfg_prescale_o, \
    cfg_eng_require_o, \
    cfg_eng_forbid_o, \
    cfg_core_threshold_o, \
    cfg_core_reset_o, \
    cfg_core_leak_o, \
    cfg_core_refractory_o, \
    cfg_l2_threshold_o, \
    cfg_l2_reset_o, \
    cfg_l2_leak_o, \
    cfg_l2_refractory_o, \
    cfg_tower_delay_o, \
    cfg_tile_delay_o, \
    cfg_veto_map_o, \
    cfg_ro_width_o, \
    cfg_ro_holdoff_o, \
    cfg_ro_override_o \
  }

bind tk_cfg tk_props_cfg_chk #(
    .ACTIVE_W($bits(`TK_PROPS_ACTIVE_SET))
) u_tk_props_cfg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .active_set(`TK_PROPS_ACTIVE_SET),
    .commit_inhibit_o(commit_inhibit_o),
    .window_busy_i(window_busy_i),
    .events_in_flight_i(events_in_flight_i)
);

`undef TK_PROPS_ACTIVE_SET

bind tk_fault_watch tk_props_watch_chk u_tk_props_watch_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .heartbeat_i  (heartbeat_i),
    .cfg_timeout_i(cfg_timeout_i),
    .unit_rst_o   (unit_rst_o),
    .unit_settle_o(unit_settle_o)
);
