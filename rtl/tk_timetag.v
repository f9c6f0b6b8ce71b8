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

  wire [5:0] state_mismatch;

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
  wire [WIDE_W-1:0] nominal;
  wire [WIDE_W-1:0] nominal_less_one;
  wire [WIDE_W-1:0] period_min;
  wire [WIDE_W-1:0] period_min_less_one;
  wire [WIDE_W-1:0] period_max;
  wire [WIDE_W-1:0] half_period;
  wire [WIDE_W-1:0] half_less_one;
  wire [WIDE_W-1:0] wrap_nominal;
  wire [WIDE_W-1:0] wrap_half;
  wire [WIDE_W-1:0] nominal_wide = {1'b0, cfg_nominal};
  wire [WIDE_W-1:0] tolerance_wide = {{(WIDE_W - TOL_W) {1'b0}}, cfg_tolerance};
  wire [WIDE_W-1:0] half_wide = {2'b00, cfg_nominal[CYC_W-1:1]};
  wire [WIDE_W-1:0] min_wide;
  wire [WIDE_W-1:0] max_wide;
  wire [WIDE_W-1:0] nominal_less_one_wide;
  wire [WIDE_W-1:0] min_less_one_wide;
  wire [WIDE_W-1:0] half_less_one_wide;
  wire [WIDE_W-1:0] wrap_half_wide;

  // Add with a Kogge-Stone prefix tree. Every level is kept, because synthesis
  // otherwise rebuilds each sum as a ripple chain that misses the clock.
  localparam ADDS = 12;
  localparam LEVELS = $clog2(WIDE_W);

  wire [ADDS*WIDE_W-1:0] add_a;
  wire [ADDS*WIDE_W-1:0] add_b;
  wire [ADDS-1:0] add_carry;
  wire [ADDS*WIDE_W-1:0] add_sum;

  genvar add;
  genvar level;
  genvar position;

  generate
    for (add = 0; add < ADDS; add = add + 1) begin : g_add
      wire [WIDE_W-1:0] a = add_a[add*WIDE_W+:WIDE_W];
      wire [WIDE_W-1:0] b = add_b[add*WIDE_W+:WIDE_W];
      wire carry_in = add_carry[add];
      wire [WIDE_W-1:0] half_sum = a ^ b;
      wire [WIDE_W-1:0] carry;

      // Join each position with the one 2^(level-1) below it. Each node is a
      // net of its own, because a simulator wakes every reader of a vector
      // when any one of its bits changes.
      for (level = 0; level <= LEVELS; level = level + 1) begin : g_level
        for (position = 0; position < WIDE_W; position = position + 1) begin : g_position
          localparam LOW = position - (1 << level) / 2;
          /* verilator lint_off UNUSEDSIGNAL */  // the last level of propagate and the top carry are not needed
          (* keep *)
          wire generate_bit;
          (* keep *)
          wire propagate_bit;
          /* verilator lint_on UNUSEDSIGNAL */

          if (level == 0 && position == 0) begin : g_carry_in
            // Fold the carry in into the generate of bit 0
            assign generate_bit  = (a[0] & b[0]) | (half_sum[0] & carry_in);
            assign propagate_bit = half_sum[0];
          end else if (level == 0) begin : g_input
            assign generate_bit  = a[position] & b[position];
            assign propagate_bit = half_sum[position];
          end else if (LOW >= 0) begin : g_join
            assign generate_bit = g_level[level-1].g_position[position].generate_bit |
                (g_level[level-1].g_position[position].propagate_bit &
                 g_level[level-1].g_position[LOW].generate_bit);
            assign propagate_bit = g_level[level-1].g_position[position].propagate_bit &
                g_level[level-1].g_position[LOW].propagate_bit;
          end else begin : g_pass
            assign generate_bit  = g_level[level-1].g_position[position].generate_bit;
            assign propagate_bit = g_level[level-1].g_position[position].propagate_bit;
          end

          // Take the carry into the next bit from the last level
          if (level == LEVELS && position == 0) begin : g_carry_low
            assign carry[0] = carry_in;
          end
          if (level == LEVELS && position < WIDE_W - 1) begin : g_carry
            assign carry[position+1] = generate_bit;
          end
        end
      end

      assign add_sum[add*WIDE_W+:WIDE_W] = half_sum ^ carry;
    end
  endgenerate

  // Form the limits from the configuration, N - T as N + ~T + 1 and
  // N + N / 2 - 1 from its carry-save form
  localparam [WIDE_W-1:0] ALL_ONES = {WIDE_W{1'b1}};

  assign add_a[0*WIDE_W+:WIDE_W] = nominal_wide;
  assign add_b[0*WIDE_W+:WIDE_W] = ALL_ONES;
  assign add_carry[0] = 1'b0;
  assign nominal_less_one_wide = add_sum[0*WIDE_W+:WIDE_W];

  assign add_a[1*WIDE_W+:WIDE_W] = nominal_wide;
  assign add_b[1*WIDE_W+:WIDE_W] = ~tolerance_wide;
  assign add_carry[1] = 1'b1;
  assign min_wide = add_sum[1*WIDE_W+:WIDE_W];

  assign add_a[2*WIDE_W+:WIDE_W] = nominal_wide;
  assign add_b[2*WIDE_W+:WIDE_W] = ~tolerance_wide;
  assign add_carry[2] = 1'b0;
  assign min_less_one_wide = add_sum[2*WIDE_W+:WIDE_W];

  assign add_a[3*WIDE_W+:WIDE_W] = nominal_wide;
  assign add_b[3*WIDE_W+:WIDE_W] = tolerance_wide;
  assign add_carry[3] = 1'b0;
  assign max_wide = add_sum[3*WIDE_W+:WIDE_W];

  assign add_a[4*WIDE_W+:WIDE_W] = half_wide;
  assign add_b[4*WIDE_W+:WIDE_W] = ALL_ONES;
  assign add_carry[4] = 1'b0;
  assign half_less_one_wide = add_sum[4*WIDE_W+:WIDE_W];

  assign add_a[5*WIDE_W+:WIDE_W] = ~(nominal_wide ^ half_wide);
  assign add_b[5*WIDE_W+:WIDE_W] = {nominal_wide[WIDE_W-2:0] | half_wide[WIDE_W-2:0], 1'b0};
  assign add_carry[5] = 1'b0;
  assign wrap_half_wide = add_sum[5*WIDE_W+:WIDE_W];

  // Form the limits of the reset configuration
  localparam [WIDE_W-1:0] RESET_N = {1'b0, RESET_NOMINAL};
  localparam [WIDE_W-1:0] RESET_T = {{(WIDE_W - TOL_W) {1'b0}}, RESET_TOLERANCE};
  localparam [WIDE_W-1:0] RESET_HALF = RESET_N >> 1;
  localparam [WIDE_W-1:0] RESET_N_LESS_ONE = RESET_N - 1'b1;
  localparam [WIDE_W-1:0] RESET_MIN = RESET_N - RESET_T;
  localparam [WIDE_W-1:0] RESET_MIN_LESS_ONE = RESET_MIN - 1'b1;
  localparam [WIDE_W-1:0] RESET_MAX = RESET_N + RESET_T;
  localparam [WIDE_W-1:0] RESET_HALF_LESS_ONE = RESET_HALF - 1'b1;
  localparam [WIDE_W-1:0] RESET_WRAP_NOMINAL = {RESET_N_LESS_ONE[CYC_W-1:0], 1'b1};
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
        {nominal_less_one_wide[CYC_W-1:0], 1'b1},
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

  // Keep the compare results of the count c = cyc + 1 and of the spacing in
  // registers, set one cycle ahead from the candidate of the next cycle
  localparam FLAG_W = 6;
  localparam [WIDE_W-1:0] ONE = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  localparam [WIDE_W-1:0] ZERO = {WIDE_W{1'b0}};

  wire [FLAG_W-1:0] flags;
  reg [FLAG_W-1:0] flags_next;
  wire reach_min = flags[5];
  wire past_max = flags[4];
  wire reach_nominal = flags[3];
  wire reach_half = flags[2];
  wire spacing_legal;
  wire spacing_ok = spacing_seen && spacing_legal && !local_rst_i && flags[1] && flags[0];

  // Compare registered values with balanced trees, one per compare. Each node
  // is a net of its own, as in the adders.
  localparam COMPARES = 13;

  wire [COMPARES*WIDE_W-1:0] compare_a;
  wire [COMPARES*WIDE_W-1:0] compare_b;
  wire [COMPARES-1:0] at_least;

  genvar compare;
  genvar stage;
  genvar node;

  generate
    for (compare = 0; compare < COMPARES; compare = compare + 1) begin : g_compare
      wire [WIDE_W-1:0] a = compare_a[compare*WIDE_W+:WIDE_W];
      wire [WIDE_W-1:0] b = compare_b[compare*WIDE_W+:WIDE_W];

      // Join each node with the one 2^(stage-1) above it
      for (stage = 0; stage <= LEVELS; stage = stage + 1) begin : g_stage
        for (node = 0; node < WIDE_W; node = node + (1 << stage)) begin : g_node
          localparam HIGH = node + (1 << stage) / 2;
          wire greater_bit;
          wire equal_bit;

          if (stage == 0) begin : g_input
            assign greater_bit = a[node] & ~b[node];
            assign equal_bit   = ~(a[node] ^ b[node]);
          end else if (HIGH < WIDE_W) begin : g_join
            assign greater_bit = g_stage[stage-1].g_node[HIGH].greater_bit |
                (g_stage[stage-1].g_node[HIGH].equal_bit & g_stage[stage-1].g_node[node].greater_bit);
            assign equal_bit = g_stage[stage-1].g_node[HIGH].equal_bit &
                g_stage[stage-1].g_node[node].equal_bit;
          end else begin : g_pass
            assign greater_bit = g_stage[stage-1].g_node[node].greater_bit;
            assign equal_bit   = g_stage[stage-1].g_node[node].equal_bit;
          end
        end
      end

      assign at_least[compare] = g_stage[LEVELS].g_node[0].greater_bit |
          g_stage[LEVELS].g_node[0].equal_bit;
    end
  endgenerate

  // Compare the restart candidates, c = 1 with spacing 0
  assign compare_a[0*WIDE_W+:WIDE_W]  = ONE;
  assign compare_b[0*WIDE_W+:WIDE_W]  = period_min;

  assign compare_a[1*WIDE_W+:WIDE_W]  = period_max;
  assign compare_b[1*WIDE_W+:WIDE_W]  = ONE;

  assign compare_a[2*WIDE_W+:WIDE_W]  = ONE;
  assign compare_b[2*WIDE_W+:WIDE_W]  = nominal;

  assign compare_a[3*WIDE_W+:WIDE_W]  = ONE;
  assign compare_b[3*WIDE_W+:WIDE_W]  = half_period;

  assign compare_a[4*WIDE_W+:WIDE_W]  = ZERO;
  assign compare_b[4*WIDE_W+:WIDE_W]  = period_min;

  // Compare the counting candidates, c + 1 and spacing + 1
  assign compare_a[5*WIDE_W+:WIDE_W]  = count;
  assign compare_b[5*WIDE_W+:WIDE_W]  = period_min_less_one;

  assign compare_a[6*WIDE_W+:WIDE_W]  = count;
  assign compare_b[6*WIDE_W+:WIDE_W]  = period_max;

  assign compare_a[7*WIDE_W+:WIDE_W]  = count;
  assign compare_b[7*WIDE_W+:WIDE_W]  = nominal_less_one;

  assign compare_a[8*WIDE_W+:WIDE_W]  = count;
  assign compare_b[8*WIDE_W+:WIDE_W]  = half_less_one;

  assign compare_a[9*WIDE_W+:WIDE_W]  = count;
  assign compare_b[9*WIDE_W+:WIDE_W]  = wrap_nominal;

  assign compare_a[10*WIDE_W+:WIDE_W] = count;
  assign compare_b[10*WIDE_W+:WIDE_W] = wrap_half;

  assign compare_a[11*WIDE_W+:WIDE_W] = spacing;
  assign compare_b[11*WIDE_W+:WIDE_W] = period_min_less_one;

  assign compare_a[12*WIDE_W+:WIDE_W] = spacing;
  assign compare_b[12*WIDE_W+:WIDE_W] = period_max;

  // Flags of the restart candidates
  wire [FLAG_W-1:0] flags_restart = {
    at_least[0], !at_least[1], at_least[2], at_least[3], at_least[4], 1'b1
  };

  // Flags of the first cycle after reset, from the reset limits
  localparam [FLAG_W-1:0] RESET_FLAGS = {
    RESET_MIN <= ONE, RESET_MAX == ZERO, RESET_N <= ONE, RESET_HALF <= ONE, RESET_MIN == ZERO, 1'b1
  };

  // Flags of the counting candidates
  wire [3:0] flags_count = {at_least[5], at_least[6], at_least[7], at_least[8]};
  wire [1:0] flags_wrap = {at_least[9], at_least[10]};
  wire [1:0] flags_spacing = (&spacing) ? flags[1:0] : {at_least[11], !at_least[12]};
  wire [1:0] flags_spacing_one = {at_least[0], at_least[1]};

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
  wire [WIDE_W-1:0] count_inc;
  wire [ CYC_W-1:0] count_wrap;
  wire [WIDE_W-1:0] count_wrap_inc;
  wire [WIDE_W-1:0] count_one = {{(WIDE_W - 1) {1'b0}}, 1'b1};
  wire [WIDE_W-1:0] spacing_inc;
  wire [ SEC_W-1:0] sec_inc;

  assign add_a[6*WIDE_W+:WIDE_W] = count;
  assign add_b[6*WIDE_W+:WIDE_W] = ZERO;
  assign add_carry[6] = 1'b1;
  assign count_inc = add_sum[6*WIDE_W+:WIDE_W];

  assign add_a[7*WIDE_W+:WIDE_W] = count;
  assign add_b[7*WIDE_W+:WIDE_W] = ~nominal;
  assign add_carry[7] = 1'b1;
  assign count_wrap = add_sum[7*WIDE_W+:CYC_W];

  assign add_a[8*WIDE_W+:WIDE_W] = count;
  assign add_b[8*WIDE_W+:WIDE_W] = ~nominal_less_one;
  assign add_carry[8] = 1'b1;
  assign count_wrap_inc = add_sum[8*WIDE_W+:WIDE_W];

  assign add_a[9*WIDE_W+:WIDE_W] = spacing;
  assign add_b[9*WIDE_W+:WIDE_W] = ZERO;
  assign add_carry[9] = 1'b1;
  assign spacing_inc = add_sum[9*WIDE_W+:WIDE_W];

  assign add_a[10*WIDE_W+:WIDE_W] = {{(WIDE_W - SEC_W) {1'b0}}, sec};
  assign add_b[10*WIDE_W+:WIDE_W] = ZERO;
  assign add_carry[10] = 1'b1;
  assign sec_inc = add_sum[10*WIDE_W+:SEC_W];

  // Step the cycle field for the beat's step check
  wire [WIDE_W-1:0] cyc_inc_wide;

  assign add_a[11*WIDE_W+:WIDE_W] = {{(WIDE_W - CYC_W) {1'b0}}, cyc};
  assign add_b[11*WIDE_W+:WIDE_W] = ZERO;
  assign add_carry[11] = 1'b1;
  assign cyc_inc_wide = add_sum[11*WIDE_W+:WIDE_W];

  wire unused_sum = ^{
    add_sum[7*WIDE_W+CYC_W], add_sum[10*WIDE_W+SEC_W+:WIDE_W-SEC_W], cyc_inc_wide[WIDE_W-1:CYC_W]
  };
  wire [SEC_W-1:0] sec_restart = pending_valid ? pending_sec : sec_inc;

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
      step_cyc_inc_reg <= cyc_inc_wide[CYC_W-1:0];
    end
  end

  assign legal_o = spacing_legal && (step_count_reg == step_cyc_inc_reg);

  assign time_tag_o = {sec, cyc};
  assign flywheel_o = flywheel;
  assign early_o = early;
  assign step_o = step;
  assign mismatch_o = |state_mismatch;

endmodule
