// Tiaki-TRG PPS time tag

`include "tk_defs.vh"

module tk_timetag (
    input clk,
    input rst_n,
    input local_rst_i,

    input pps_i,
    input [`TK_TAG_SEC_W-1:0] mission_time_i,
    input mission_time_valid_i,
    input [`TK_TAG_CYC_W-1:0] cfg_nominal_i,
    input [23:0] cfg_tolerance_i,

    output [`TK_TAG_W-1:0] time_tag_o,
    output flywheel_o,
    output early_o,
    output step_o,
    output legal_o,
    output mismatch_o
);

  localparam CYC_W = `TK_TAG_CYC_W;
  localparam SEC_W = `TK_TAG_SEC_W;
  localparam WIDE_W = CYC_W + 1;
  localparam TOL_W = 24;

  // Detect PPS edges after the voted synchronizer
  wire pps_sync;
  wire pps_prev;
  wire pps_edge;

  tk_sync_vote #(
      .WIDTH(1)
  ) u_pps_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(pps_i),
      .sync_o (pps_sync)
  );

  assign pps_edge = pps_sync && !pps_prev;

  wire [6:0] state_mismatch;

  // Hold the time tag state
  wire [CYC_W-1:0] cyc;
  wire [SEC_W-1:0] sec;
  wire [WIDE_W-1:0] count;
  wire flywheel;
  wire spacing_seen;
  wire [WIDE_W-1:0] spacing;
  wire pending_valid;
  wire [SEC_W-1:0] pending_sec;

  reg [CYC_W-1:0] cyc_next;
  reg [WIDE_W-1:0] count_next;
  reg [SEC_W-1:0] sec_next;
  reg flywheel_next;
  reg spacing_seen_next;
  reg [WIDE_W-1:0] spacing_next;
  reg restart;
  reg early;
  reg step;

  // Hold a local copy of the configuration ahead of the limit adders. It is
  // reloaded in every cycle, and reset to the reset configuration so that the
  // limits are right from the first cycle after reset.
  localparam [CYC_W-1:0] RESET_NOMINAL = `TK_DEF_TIME_NOMINAL;
  localparam [TOL_W-1:0] RESET_TOLERANCE = `TK_DEF_TIME_TOLERANCE;

  wire [CYC_W-1:0] cfg_nominal;
  wire [TOL_W-1:0] cfg_tolerance;

  tk_tmr_reg #(
      .WIDTH(CYC_W + TOL_W),
      .RESET_VALUE({RESET_TOLERANCE, RESET_NOMINAL})
  ) u_cfg (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({cfg_tolerance_i, cfg_nominal_i}),
      .q_o       ({cfg_tolerance, cfg_nominal}),
      .mismatch_o(state_mismatch[5])
  );

  // Register the period limits, so that a new nominal or tolerance is used
  // two cycles after it arrives
  localparam [WIDE_W-1:0] ONE = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  localparam [WIDE_W-1:0] ZERO = {WIDE_W{1'b0}};

  wire [WIDE_W-1:0] nominal;
  wire [WIDE_W-1:0] nominal_less_one;
  wire [WIDE_W-1:0] period_min;
  wire [WIDE_W-1:0] period_min_less_one;
  wire [WIDE_W-1:0] period_max;
  wire [WIDE_W-1:0] half_period;
  wire [WIDE_W-1:0] half_less_one;
  wire [WIDE_W-1:0] wrap_nominal;
  wire [WIDE_W-1:0] wrap_half;

  // Form the limits from the configuration
  wire [WIDE_W-1:0] nominal_wide = {1'b0, cfg_nominal};
  wire [WIDE_W-1:0] tolerance_wide = {{(WIDE_W - TOL_W) {1'b0}}, cfg_tolerance};
  wire [WIDE_W-1:0] half_wide = {2'b00, cfg_nominal[CYC_W-1:1]};
  wire [WIDE_W-1:0] nominal_less_one_wide = nominal_wide - ONE;
  // Clamp the shortest period at zero. A commit loads TIME_NOMINAL a cycle
  // before TIME_TOLERANCE, so for one cycle a lowered nominal can meet an old
  // tolerance above it, and every count then reaches the minimum.
  wire tolerance_at_nominal = tolerance_wide >= nominal_wide;
  wire tolerance_over_nominal = tolerance_wide > nominal_wide;
  wire [WIDE_W-1:0] min_wide = tolerance_over_nominal ? ZERO : nominal_wide - tolerance_wide;
  wire [WIDE_W-1:0] min_less_one_wide = tolerance_at_nominal ? ZERO : nominal_wide - tolerance_wide - ONE;
  wire [WIDE_W-1:0] max_wide = nominal_wide + tolerance_wide;
  wire [WIDE_W-1:0] half_less_one_wide = half_wide - ONE;

  // Form the thresholds of the first flywheel count, c - N + 1. A step that
  // starts to flywheel subtracts the nominal in use, which u_limits holds now,
  // and its flags compare against the limits that u_limits will hold next.
  wire [WIDE_W-1:0] wrap_nominal_wide = nominal + nominal_wide - ONE;
  wire [WIDE_W-1:0] wrap_half_wide = nominal + half_wide - ONE;

  // Form the limits of the reset configuration
  localparam [WIDE_W-1:0] RESET_N = {1'b0, RESET_NOMINAL};
  localparam [WIDE_W-1:0] RESET_T = {{(WIDE_W - TOL_W) {1'b0}}, RESET_TOLERANCE};
  localparam [WIDE_W-1:0] RESET_HALF = RESET_N >> 1;
  localparam [WIDE_W-1:0] RESET_N_LESS_ONE = RESET_N - 1'b1;
  localparam [WIDE_W-1:0] RESET_MIN = RESET_N - RESET_T;
  localparam [WIDE_W-1:0] RESET_MIN_LESS_ONE = RESET_MIN - 1'b1;
  localparam [WIDE_W-1:0] RESET_MAX = RESET_N + RESET_T;
  localparam [WIDE_W-1:0] RESET_HALF_LESS_ONE = RESET_HALF - 1'b1;
  localparam [WIDE_W-1:0] RESET_WRAP_NOMINAL = RESET_N + RESET_N - 1'b1;
  localparam [WIDE_W-1:0] RESET_WRAP_HALF = RESET_N + RESET_HALF - 1'b1;

  tk_tmr_reg #(
      .WIDTH(9 * WIDE_W),
      .RESET_VALUE({
        RESET_N,
        RESET_N_LESS_ONE,
        RESET_MIN,
        RESET_MIN_LESS_ONE,
        RESET_MAX,
        RESET_HALF,
        RESET_HALF_LESS_ONE,
        RESET_WRAP_NOMINAL,
        RESET_WRAP_HALF
      })
  ) u_limits (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        nominal_wide,
        nominal_less_one_wide,
        min_wide,
        min_less_one_wide,
        max_wide,
        half_wide,
        half_less_one_wide,
        wrap_nominal_wide,
        wrap_half_wide
      }),
      .q_o({
        nominal,
        nominal_less_one,
        period_min,
        period_min_less_one,
        period_max,
        half_period,
        half_less_one,
        wrap_nominal,
        wrap_half
      }),
      .mismatch_o(state_mismatch[2])
  );

  // Keep the nominal a cycle longer. The flags of a cycle are set against the
  // limits of the cycle before, which are therefore the ones in use, and a step
  // subtracts that nominal, not the one u_limits holds in the same cycle.
  wire [CYC_W-1:0] nominal_in_use;
  wire [WIDE_W-1:0] nominal_less_one_in_use;

  tk_tmr_reg #(
      .WIDTH(CYC_W + WIDE_W),
      .RESET_VALUE({RESET_N[CYC_W-1:0], RESET_N_LESS_ONE})
  ) u_in_use (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({nominal[CYC_W-1:0], nominal_less_one}),
      .q_o       ({nominal_in_use, nominal_less_one_in_use}),
      .mismatch_o(state_mismatch[6])
  );

  // Keep the compare results of the count c = cyc + 1 and of the spacing in
  // registers, set one cycle ahead from the candidate of the next cycle
  localparam FLAG_W = 6;

  wire [FLAG_W-1:0] flags;
  reg [FLAG_W-1:0] flags_next;
  wire reach_min = flags[5];
  wire past_max = flags[4];
  wire reach_nominal = flags[3];
  wire reach_half = flags[2];
  wire spacing_legal;
  wire spacing_ok = spacing_seen && spacing_legal && !local_rst_i && flags[1] && flags[0];

  // Flags of the restart candidates, c = 1 with spacing 0
  wire [FLAG_W-1:0] flags_restart = {
    period_min <= ONE,
    period_max == ZERO,
    nominal <= ONE,
    half_period <= ONE,
    period_min == ZERO,
    1'b1
  };

  // Flags of the first cycle after reset, from the reset limits
  localparam [FLAG_W-1:0] RESET_FLAGS = {
    RESET_MIN <= ONE, RESET_MAX == ZERO, RESET_N <= ONE, RESET_HALF <= ONE, RESET_MIN == ZERO, 1'b1
  };

  // Flags of the counting candidates, c + 1 and spacing + 1
  wire [3:0] flags_count = {
    count >= period_min_less_one,
    count >= period_max,
    count >= nominal_less_one,
    count >= half_less_one
  };
  wire [1:0] flags_wrap = {count >= wrap_nominal, count >= wrap_half};
  wire [1:0] flags_spacing = (&spacing) ? flags[1:0] : {spacing >= period_min_less_one, spacing < period_max};
  wire [1:0] flags_spacing_one = {period_min <= ONE, period_max != ZERO};

  tk_tmr_reg #(
      .WIDTH(FLAG_W),
      .RESET_VALUE(RESET_FLAGS)
  ) u_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (flags_next),
      .q_o       (flags),
      .mismatch_o(state_mismatch[4])
  );

  // Prepare every candidate from registers
  wire [WIDE_W-1:0] count_inc = count + ONE;
  wire [ CYC_W-1:0] count_wrap = count[CYC_W-1:0] - nominal_in_use;
  wire [WIDE_W-1:0] count_wrap_inc = count - nominal_less_one_in_use;
  wire [WIDE_W-1:0] count_one = ONE;
  wire [WIDE_W-1:0] spacing_inc = spacing + ONE;
  wire [ SEC_W-1:0] sec_inc = sec + {{(SEC_W - 1) {1'b0}}, 1'b1};

  // Step the cycle field for the beat's step check
  wire [ CYC_W-1:0] cyc_inc = cyc + {{(CYC_W - 1) {1'b0}}, 1'b1};

  wire [ SEC_W-1:0] sec_restart = pending_valid ? pending_sec : sec_inc;

  always @(*) begin
    cyc_next = count[CYC_W-1:0];
    count_next = count_inc;
    flags_next = {flags_count, flags_restart[1:0]};
    sec_next = sec;
    flywheel_next = flywheel;
    spacing_seen_next = 1'b0;
    spacing_next = {WIDE_W{1'b0}};
    restart = 1'b0;
    early = 1'b0;
    step = 1'b0;
    if (!flywheel) begin
      if (pps_edge && reach_min) begin
        restart = 1'b1;
        cyc_next = {CYC_W{1'b0}};
        count_next = count_one;
        flags_next = flags_restart;
        sec_next = sec_restart;
      end else if (pps_edge) begin
        early = 1'b1;
      end else if (past_max) begin
        flywheel_next = 1'b1;
        cyc_next = count_wrap;
        count_next = count_wrap_inc;
        flags_next = {2'b00, flags_wrap, flags_restart[1:0]};
        sec_next = sec_inc;
      end
    end else begin
      // Run at the nominal period and measure the spacing between edges
      flags_next[1:0] = flags_spacing;
      if (reach_nominal) begin
        cyc_next = {CYC_W{1'b0}};
        count_next = count_one;
        flags_next[5:2] = flags_restart[5:2];
        sec_next = sec_inc;
      end
      spacing_seen_next = spacing_seen;
      spacing_next = (&spacing) ? spacing : spacing_inc;
      if (pps_edge && spacing_ok) begin
        restart = 1'b1;
        step = 1'b1;
        flywheel_next = 1'b0;
        cyc_next = {CYC_W{1'b0}};
        count_next = count_one;
        flags_next = flags_restart;
        if (pending_valid) begin
          sec_next = pending_sec;
        end else if (reach_half) begin
          sec_next = sec_inc;
        end else begin
          sec_next = sec;
        end
        spacing_seen_next = 1'b0;
        spacing_next = {WIDE_W{1'b0}};
      end else if (pps_edge) begin
        spacing_seen_next = 1'b1;
        spacing_next = {{(WIDE_W - 1) {1'b0}}, 1'b1};
        flags_next[1:0] = flags_spacing_one;
      end
    end
    if (local_rst_i) begin
      spacing_seen_next = 1'b0;
      spacing_next = {WIDE_W{1'b0}};
    end else if (!spacing_legal) begin
      spacing_seen_next = spacing_seen;
      spacing_next = spacing;
    end
  end

  // A strobe in the restart cycle stays pending for the next second
  reg pending_valid_next;
  reg [SEC_W-1:0] pending_sec_next;

  always @(*) begin
    pending_valid_next = pending_valid;
    pending_sec_next   = pending_sec;
    if (mission_time_valid_i) begin
      pending_valid_next = 1'b1;
      pending_sec_next   = mission_time_i;
    end else if (restart) begin
      pending_valid_next = 1'b0;
    end
  end

  // Locked, the spacing is always clear. Flywheeling, a spacing that has seen
  // an edge is at least one. Any other spacing is held until the local reset
  // clears it, so the unit stops beating.
  wire spacing_zero = spacing == {WIDE_W{1'b0}};

  assign spacing_legal = flywheel ? !(spacing_seen && spacing_zero) : !spacing_seen && spacing_zero;

  // Triplicate the time tag state

  tk_tmr_reg #(
      .WIDTH(CYC_W + SEC_W)
  ) u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({sec_next, cyc_next}),
      .q_o       ({sec, cyc}),
      .mismatch_o(state_mismatch[0])
  );

  tk_tmr_reg #(
      .WIDTH(WIDE_W),
      .RESET_VALUE({{(WIDE_W - 1) {1'b0}}, 1'b1})
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (count_next),
      .q_o       (count),
      .mismatch_o(state_mismatch[3])
  );

  tk_tmr_reg #(
      .WIDTH(4 + WIDE_W + SEC_W)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        pps_sync,
        flywheel_next,
        spacing_seen_next,
        pending_valid_next,
        spacing_next,
        pending_sec_next
      }),
      .q_o({pps_prev, flywheel, spacing_seen, pending_valid, spacing, pending_sec}),
      .mismatch_o(state_mismatch[1])
  );

  // The count always runs one ahead of the cycle field. Compare the two a
  // cycle late from registers, because the increment and the compare behind
  // the voters do not fit one cycle. A broken step then stops the beat one
  // cycle later.
  reg [CYC_W-1:0] step_count_reg;
  reg [CYC_W-1:0] step_cyc_inc_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      step_count_reg   <= {{(CYC_W - 1) {1'b0}}, 1'b1};
      step_cyc_inc_reg <= {{(CYC_W - 1) {1'b0}}, 1'b1};
    end else begin
      step_count_reg   <= count[CYC_W-1:0];
      step_cyc_inc_reg <= cyc_inc;
    end
  end

  assign legal_o = spacing_legal && (step_count_reg == step_cyc_inc_reg);

  assign time_tag_o = {sec, cyc};
  assign flywheel_o = flywheel;
  assign early_o = early;
  assign step_o = step;
  assign mismatch_o = |state_mismatch;

endmodule
