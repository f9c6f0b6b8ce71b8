// Watchdog and fault manager

`include "tk_defs.vh"

module tk_fault_mgr (
    input clk,
    input rst_n,

    input [`TK_N_UNITS-1:0] heartbeat_i,
    input [`TK_TAG_W-1:0] time_tag_i,
    input [`TK_N_UNITS*`TK_WD_TIMEOUT_W-1:0] cfg_timeout_i,
    input [`TK_WD_LIMIT_W-1:0] cfg_limit_i,
    input [`TK_WD_WINDOW_W-1:0] cfg_window_i,
    input irq_enable_i,

    input cfg_ecc_fault_i,
    input cfg_crc_fault_i,
    input l1_ecc_fault_i,
    input l2_ecc_fault_i,
    input flight_ecc_fault_i,
    input safe_mode_i,

    input pop_i,

    output [`TK_N_UNITS-1:0] unit_rst_o,
    output [`TK_N_UNITS-1:0] unit_settle_o,
    output front_inhibit_o,
    output safe_request_o,

    output fault_valid_o,
    output [`TK_UNIT_W-1:0] fault_unit_o,
    output [`TK_CAUSE_W-1:0] fault_cause_o,
    output [`TK_TAG_W-1:0] fault_time_o,
    output [5:0] fault_level_o,
    output [`TK_SMALL_CNT_W-1:0] fault_overflow_o,
    output [`TK_SMALL_CNT_W-1:0] reset_count_o,
    output fault_uncorr_o,
    output fault_scrubbed_o,
    output fault_irq_o,
    output tmr_mismatch_o
);

  localparam NU = `TK_N_UNITS;
  localparam TAG_W = `TK_TAG_W;
  localparam UNIT_W = `TK_UNIT_W;
  localparam CAUSE_W = `TK_CAUSE_W;
  localparam CNT_W = `TK_SMALL_CNT_W;
  localparam WIN_W = `TK_WD_WINDOW_W;
  localparam LIMIT_W = `TK_WD_LIMIT_W;
  localparam ENTRY_W = TAG_W + CAUSE_W + UNIT_W;
  localparam DEPTH = `TK_FAULT_DEPTH;
  localparam LEVEL_W = $clog2(DEPTH + 1);

  // Fault sources: one per watched unit, then the fault inputs
  localparam SRC_CFG_ECC = NU;
  localparam SRC_CFG_CRC = NU + 1;
  localparam SRC_L1_ECC = NU + 2;
  localparam SRC_L2_ECC = NU + 3;
  localparam SRC_FLIGHT_ECC = NU + 4;
  localparam SRC_SAFE = NU + 5;
  localparam N_SRC = NU + 6;

  // Safe-mode count holds fewer than WD_LIMIT resets plus one cycle of new ones
  localparam SAFE_CNT_W = LIMIT_W + 1;

  // Control state kept in one triplet: pending faults, entry edge, safe-mode
  // count, reset count, dropped count and the safe request
  localparam ST_PEND = 0;
  localparam ST_SAFE_SEEN = ST_PEND + N_SRC;
  localparam ST_SAFE_CNT = ST_SAFE_SEEN + 1;
  localparam ST_RESETS = ST_SAFE_CNT + SAFE_CNT_W;
  localparam ST_DROPS = ST_RESETS + CNT_W;
  localparam ST_REQUEST = ST_DROPS + CNT_W;
  localparam STATE_W = ST_REQUEST + 1;

  // Serve decision: grant, serve flag, unit and cause of the next source to log
  localparam SV_GRANT = 0;
  localparam SV_SERVE = SV_GRANT + N_SRC;
  localparam SV_UNIT = SV_SERVE + 1;
  localparam SV_CAUSE = SV_UNIT + UNIT_W;
  localparam SERVE_W = SV_CAUSE + CAUSE_W;

  // Watchdog per unit
  wire [NU-1:0] timeout;
  wire [NU-1:0] watch_mismatch;

  genvar u;
  generate
    for (u = 0; u < NU; u = u + 1) begin : g_watch
      tk_fault_watch u_watch (
          .clk          (clk),
          .rst_n        (rst_n),
          .heartbeat_i  (heartbeat_i[u]),
          .cfg_timeout_i(cfg_timeout_i[`TK_WD_TIMEOUT_W*u+:`TK_WD_TIMEOUT_W]),
          .timeout_o    (timeout[u]),
          .unit_rst_o   (unit_rst_o[u]),
          .unit_settle_o(unit_settle_o[u]),
          .mismatch_o   (watch_mismatch[u])
      );
    end
  endgenerate

  assign front_inhibit_o = unit_settle_o[`TK_UNIT_COND] || unit_settle_o[`TK_UNIT_LINK] ||
      unit_settle_o[`TK_UNIT_COINC] || unit_settle_o[`TK_UNIT_TRIGGER];

  // Voted control state
  wire [STATE_W-1:0] state_q;
  wire [N_SRC-1:0] pending = state_q[ST_PEND+:N_SRC];
  wire safe_seen = state_q[ST_SAFE_SEEN];
  wire [SAFE_CNT_W-1:0] safe_count = state_q[ST_SAFE_CNT+:SAFE_CNT_W];
  wire [CNT_W-1:0] reset_count = state_q[ST_RESETS+:CNT_W];
  wire [CNT_W-1:0] drop_count = state_q[ST_DROPS+:CNT_W];
  wire safe_request = state_q[ST_REQUEST];
  wire [SERVE_W-1:0] serve_q;
  wire [1:0] state_mismatch;

  // Count the bits of one word per watched unit as a balanced tree
  function automatic [3:0] ones_of_units(input [NU-1:0] bits);
    reg [1:0] pair0;
    reg [1:0] pair1;
    reg [1:0] pair2;
    reg [1:0] pair3;
    reg [1:0] pair4;
    reg [1:0] pair5;
    reg [2:0] quad0;
    reg [2:0] quad1;
    reg [2:0] quad2;
    begin
      pair0 = {1'b0, bits[0]} + {1'b0, bits[1]};
      pair1 = {1'b0, bits[2]} + {1'b0, bits[3]};
      pair2 = {1'b0, bits[4]} + {1'b0, bits[5]};
      pair3 = {1'b0, bits[6]} + {1'b0, bits[7]};
      pair4 = {1'b0, bits[8]} + {1'b0, bits[9]};
      pair5 = {1'b0, bits[10]};
      quad0 = {1'b0, pair0} + {1'b0, pair1};
      quad1 = {1'b0, pair2} + {1'b0, pair3};
      quad2 = {1'b0, pair4} + {1'b0, pair5};
      ones_of_units = ({1'b0, quad0} + {1'b0, quad1}) + {1'b0, quad2};
    end
  endfunction

  // Return whether at least `need` bits of one word per watched unit are set. Each
  // half gives the thresholds it reaches, and `need`, known from a flop early in the
  // cycle, picks the pairs that add up, so the bits pass few gates.
  localparam LOW_UNITS = NU / 2;
  localparam HIGH_UNITS = NU - LOW_UNITS;

  function automatic enough_units(input [NU-1:0] bits, input [6:0] need);
    reg [LOW_UNITS:0] low_at;
    reg [HIGH_UNITS:0] high_at;
    reg [3:0] low_ones;
    reg [3:0] high_ones;
    reg pick;
    integer i;
    integer k;
    begin
      low_ones  = 4'd0;
      high_ones = 4'd0;
      for (k = 0; k < LOW_UNITS; k = k + 1) begin
        low_ones = low_ones + {3'b000, bits[k]};
      end
      for (k = LOW_UNITS; k < NU; k = k + 1) begin
        high_ones = high_ones + {3'b000, bits[k]};
      end
      for (k = 0; k <= LOW_UNITS; k = k + 1) begin
        low_at[k] = low_ones >= k[3:0];
      end
      for (k = 0; k <= HIGH_UNITS; k = k + 1) begin
        high_at[k] = high_ones >= k[3:0];
      end
      enough_units = 1'b0;
      for (i = 0; i <= LOW_UNITS; i = i + 1) begin
        pick = need <= i[6:0];
        for (k = 1; k <= HIGH_UNITS; k = k + 1) begin
          pick = pick | ((need == i[6:0] + k[6:0]) & high_at[k]);
        end
        enough_units = enough_units | (low_at[i] & pick);
      end
    end
  endfunction

  // Raise faults into their pending bits
  wire [N_SRC-1:0] raise = {
    safe_mode_i && !safe_seen,
    flight_ecc_fault_i,
    l2_ecc_fault_i,
    l1_ecc_fault_i,
    cfg_crc_fault_i,
    cfg_ecc_fault_i,
    timeout
  };

  // Serve the lowest pending source. The decision is taken a cycle ahead from the
  // next pending set and waits in its own triplet, so the log and the counts start
  // from its flops instead of a priority chain behind the pending vote.
  wire [N_SRC-1:0] grant = serve_q[SV_GRANT+:N_SRC];
  wire serve = serve_q[SV_SERVE];
  wire [UNIT_W-1:0] serve_unit = serve_q[SV_UNIT+:UNIT_W];
  wire [CAUSE_W-1:0] serve_cause = serve_q[SV_CAUSE+:CAUSE_W];

  wire [N_SRC-1:0] pending_next = (pending & ~grant) | raise;

  reg [N_SRC-1:0] pending_below;
  integer span;
  integer s;

  always @* begin
    pending_below = {pending_next[N_SRC-2:0], 1'b0};
    for (span = 1; span < N_SRC; span = span * 2) begin
      for (s = N_SRC - 1; s >= span; s = s - 1) begin
        pending_below[s] = pending_below[s] | pending_below[s-span];
      end
    end
  end

  wire [N_SRC-1:0] grant_next = pending_next & ~pending_below;
  wire serve_next = |pending_next;

  reg [UNIT_W-1:0] unit_next;
  reg [CAUSE_W-1:0] cause_next;

  always @* begin
    unit_next  = {UNIT_W{1'b0}};
    cause_next = {CAUSE_W{1'b0}};
    for (s = 0; s < NU; s = s + 1) begin
      if (grant_next[s]) begin
        unit_next  = unit_next | s[UNIT_W-1:0];
        cause_next = cause_next | `TK_CAUSE_WATCHDOG;
      end
    end
    if (grant_next[SRC_CFG_ECC]) begin
      unit_next  = unit_next | `TK_UNIT_CFG;
      cause_next = cause_next | `TK_CAUSE_CFG_ECC;
    end
    if (grant_next[SRC_CFG_CRC]) begin
      unit_next  = unit_next | `TK_UNIT_CFG;
      cause_next = cause_next | `TK_CAUSE_CFG_CRC;
    end
    if (grant_next[SRC_L1_ECC]) begin
      unit_next  = unit_next | `TK_UNIT_L1;
      cause_next = cause_next | `TK_CAUSE_WEIGHT_ECC;
    end
    if (grant_next[SRC_L2_ECC]) begin
      unit_next  = unit_next | `TK_UNIT_L2;
      cause_next = cause_next | `TK_CAUSE_WEIGHT_ECC;
    end
    if (grant_next[SRC_FLIGHT_ECC]) begin
      unit_next  = unit_next | `TK_UNIT_TRIGGER;
      cause_next = cause_next | `TK_CAUSE_FLIGHT_ECC;
    end
    if (grant_next[SRC_SAFE]) begin
      unit_next  = unit_next | `TK_UNIT_NONE;
      cause_next = cause_next | `TK_CAUSE_SAFE_MODE;
    end
  end

  tk_tmr_reg #(
      .WIDTH(SERVE_W)
  ) u_serve (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({cause_next, unit_next, serve_next, grant_next}),
      .q_o       (serve_q),
      .mismatch_o(state_mismatch[0])
  );

  // Fault log
  wire log_full;
  wire log_empty;
  wire [LEVEL_W-1:0] log_level;
  wire [ENTRY_W-1:0] log_head;
  /* verilator lint_off UNUSEDSIGNAL */  // corrected entries are not counted
  wire log_corrected;
  /* verilator lint_on UNUSEDSIGNAL */
  wire log_uncorr;
  wire log_mismatch;
  wire log_pop = pop_i && !log_empty;

  // Offer every served fault, because the log takes a push when full only beside
  // a pop, and the late pop then stays off its head select

  tk_log_fifo #(
      .WIDTH(ENTRY_W),
      .DEPTH(DEPTH)
  ) u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_i           (serve),
      .push_data_i      ({time_tag_i, serve_cause, serve_unit}),
      .full_o           (log_full),
      .pop_i            (log_pop),
      .pop_data_o       (log_head),
      .pop_corrected_o  (log_corrected),
      .pop_uncorr_o     (log_uncorr),
      .empty_o          (log_empty),
      .level_o          (log_level),
      .scrub_corrected_o(fault_scrubbed_o),
      .mismatch_o       (log_mismatch)
  );

  // Count the timeouts of this cycle
  wire [3:0] reset_inc = ones_of_units(timeout);

  // Count dropped faults: a full log, or a source raised again before it was logged.
  // The timeouts arrive late, so their merges are counted apart and added last.
  wire [N_SRC-1:0] merged = raise & pending & ~grant;
  wire full_drop = serve && log_full && !log_pop;
  reg [2:0] drop_early;

  always @* begin
    drop_early = {2'b00, full_drop};
    for (s = NU; s < N_SRC; s = s + 1) begin
      drop_early = drop_early + {2'b00, merged[s]};
    end
  end

  wire [3:0] drop_late = ones_of_units(merged[NU-1:0]);

  // Add each count to its low bits, then carry into the high bits. The high bits
  // plus one wait in registers, so a late carry only selects them, and they step a
  // cycle after the carry. A cycle adds at most 18, so after a carry the low bits
  // hold at most 17 and cannot carry again in the next cycle.
  localparam LOW_W = 6;
  localparam HIGH_W = CNT_W - LOW_W;
  localparam UP_W = 2 * (HIGH_W + 1);

  wire [UP_W-1:0] up_q;
  wire up_mismatch;
  wire [HIGH_W-1:0] drop_high_up = up_q[0+:HIGH_W];
  wire drop_carry_q = up_q[HIGH_W];
  wire [HIGH_W-1:0] resets_high_up = up_q[HIGH_W+1+:HIGH_W];
  wire resets_carry_q = up_q[2*HIGH_W+1];

  wire [HIGH_W-1:0] drop_high_up_next = drop_carry_q ? drop_high_up + 1'b1 : drop_high_up;
  wire [HIGH_W-1:0] resets_high_up_next = resets_carry_q ? resets_high_up + 1'b1 : resets_high_up;

  // Add the drops, saturating
  wire [LOW_W:0] drop_low_early = {1'b0, drop_count[LOW_W-1:0]} + {4'b0000, drop_early};
  wire [LOW_W:0] drop_low_sum = drop_low_early + {3'b000, drop_late};
  wire drop_carry = drop_low_sum[LOW_W];
  wire drop_high_full = &drop_count[CNT_W-1:LOW_W];
  reg [CNT_W-1:0] drop_next;

  always @* begin
    if (!drop_carry) begin
      drop_next = {drop_count[CNT_W-1:LOW_W], drop_low_sum[LOW_W-1:0]};
    end else if (drop_high_full) begin
      drop_next = {CNT_W{1'b1}};
    end else begin
      drop_next = {drop_high_up, drop_low_sum[LOW_W-1:0]};
    end
  end

  // Add the resets, wrapping
  wire [LOW_W-1:0] resets_low_sum = reset_count[LOW_W-1:0] + {2'b00, reset_inc};
  // The carry compares the timeouts with the room left in the low bits
  wire [LOW_W:0] resets_room = {1'b1, {LOW_W{1'b0}}} - {1'b0, reset_count[LOW_W-1:0]};
  wire resets_carry = enough_units(timeout, resets_room);
  wire [HIGH_W-1:0] resets_high = resets_carry ? resets_high_up : reset_count[CNT_W-1:LOW_W];
  wire [CNT_W-1:0] resets_next = {resets_high, resets_low_sum[LOW_W-1:0]};

  localparam [UP_W-1:0] UP_RESET = {
    1'b0, {(HIGH_W - 1) {1'b0}}, 1'b1, 1'b0, {(HIGH_W - 1) {1'b0}}, 1'b1
  };

  tk_tmr_reg #(
      .WIDTH      (UP_W),
      .RESET_VALUE(UP_RESET)
  ) u_up (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({resets_carry, resets_high_up_next, drop_carry, drop_high_up_next}),
      .q_o       (up_q),
      .mismatch_o(up_mismatch)
  );

  // Free-running window timer, held as the timer plus one beside a flag that the
  // timer reads zero, so a new period starts from a flop
  wire [WIN_W:0] timer_q;
  wire timer_mismatch;
  wire period_start = timer_q[WIN_W];
  wire [WIN_W-1:0] timer_up = timer_q[WIN_W-1:0];

  // Step the low half of the timer, and take the high half plus one from a
  // register loaded from the timer alone, because one carry chain over the whole
  // timer misses the clock. The register lags a change of the high half by a
  // cycle, which is safe because the low half is then at most 1 and needs
  // thousands of steps to carry again.
  localparam TIMER_LOW_W = WIN_W / 2;
  localparam TIMER_HIGH_W = WIN_W - TIMER_LOW_W;

  wire [TIMER_LOW_W:0] timer_low_sum = {1'b0, timer_up[TIMER_LOW_W-1:0]} + 1'b1;
  wire [TIMER_HIGH_W-1:0] timer_high = timer_up[WIN_W-1:TIMER_LOW_W];
  wire [TIMER_HIGH_W-1:0] timer_high_up;
  wire timer_high_up_mismatch;
  wire [TIMER_HIGH_W-1:0] timer_high_next = timer_low_sum[TIMER_LOW_W] ? timer_high_up : timer_high;
  wire [WIN_W-1:0] timer_inc = {timer_high_next, timer_low_sum[TIMER_LOW_W-1:0]};

  tk_tmr_reg #(
      .WIDTH      (TIMER_HIGH_W),
      .RESET_VALUE({{(TIMER_HIGH_W - 1) {1'b0}}, 1'b1})
  ) u_timer_high_up (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (timer_high + 1'b1),
      .q_o       (timer_high_up),
      .mismatch_o(timer_high_up_mismatch)
  );

  // Wrap when the timer plus one reaches the window
  wire timer_wrap = timer_up >= cfg_window_i;
  wire [WIN_W-1:0] timer_up_next = timer_wrap ? {{(WIN_W - 1) {1'b0}}, 1'b1} : timer_inc;

  tk_tmr_reg #(
      .WIDTH      (WIN_W + 1),
      .RESET_VALUE({1'b1, {(WIN_W - 1) {1'b0}}, 1'b1})
  ) u_timer (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({timer_wrap, timer_up_next}),
      .q_o       (timer_q),
      .mismatch_o(timer_mismatch)
  );

  // Count resets per period and request safe mode at the limit. The margin to the
  // limit is found before the timeouts arrive, so they only meet a short compare.
  wire [SAFE_CNT_W-1:0] safe_base = period_start ? {SAFE_CNT_W{1'b0}} : safe_count;
  wire [SAFE_CNT_W-1:0] safe_sum = safe_base + {{(SAFE_CNT_W - 4) {1'b0}}, reset_inc};
  wire limit_off = cfg_limit_i == {LIMIT_W{1'b0}};
  wire [SAFE_CNT_W:0] limit_margin = {{(SAFE_CNT_W + 1 - LIMIT_W) {1'b0}}, cfg_limit_i} - {1'b0, safe_base};
  wire limit_reached = limit_margin[SAFE_CNT_W] || (limit_margin[SAFE_CNT_W-1:0] == {SAFE_CNT_W{1'b0}});
  wire limit_hit = !limit_off && (limit_reached || ({1'b0, reset_inc} >= limit_margin[SAFE_CNT_W-1:0]));
  wire [SAFE_CNT_W-1:0] safe_count_next = (limit_hit || limit_off) ? {SAFE_CNT_W{1'b0}} : safe_sum;
  wire request_next = limit_hit || cfg_ecc_fault_i || cfg_crc_fault_i;

  tk_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({request_next, drop_next, resets_next, safe_count_next, safe_mode_i, pending_next}),
      .q_o(state_q),
      .mismatch_o(state_mismatch[1])
  );

  assign safe_request_o = safe_request;
  assign reset_count_o = reset_count;
  assign fault_overflow_o = drop_count;

  assign fault_valid_o = !log_empty;
  assign fault_unit_o = log_head[0+:UNIT_W];
  assign fault_cause_o = log_head[UNIT_W+:CAUSE_W];
  assign fault_time_o = log_head[UNIT_W+CAUSE_W+:TAG_W];
  assign fault_level_o = log_level;
  assign fault_uncorr_o = log_uncorr;
  assign fault_irq_o = irq_enable_i && !log_empty;

  // Flag every triplet disagreement a cycle later, the flag's own copies included.
  // Log entries are coded words, whose corrections are counted apart.
  wire flag_mismatch;
  wire mismatch_any = |watch_mismatch || |state_mismatch || up_mismatch || timer_mismatch ||
      timer_high_up_mismatch ||
      log_mismatch || flag_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_flag (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mismatch_any),
      .q_o       (tmr_mismatch_o),
      .mismatch_o(flag_mismatch)
  );

endmodule
