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
    output fault_irq_o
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
  localparam SRC_SAFE = NU + 4;
  localparam N_SRC = NU + 5;
  localparam SRC_CNT_W = $clog2(N_SRC + 1);

  // Safe-mode count holds fewer than WD_LIMIT resets plus one cycle of new ones
  localparam SAFE_CNT_W = LIMIT_W + 1;

  // Control state kept in one triplet: pending faults, entry edge, window timer,
  // safe-mode count, reset count, dropped count and the safe request
  localparam ST_PEND = 0;
  localparam ST_SAFE_SEEN = ST_PEND + N_SRC;
  localparam ST_TIMER = ST_SAFE_SEEN + 1;
  localparam ST_SAFE_CNT = ST_TIMER + WIN_W;
  localparam ST_RESETS = ST_SAFE_CNT + SAFE_CNT_W;
  localparam ST_DROPS = ST_RESETS + CNT_W;
  localparam ST_REQUEST = ST_DROPS + CNT_W;
  localparam STATE_W = ST_REQUEST + 1;

  // Watchdog per unit
  wire [NU-1:0] timeout;
  wire [NU-1:0] unused_watch_mismatch;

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
          .mismatch_o   (unused_watch_mismatch[u])
      );
    end
  endgenerate

  assign front_inhibit_o = unit_settle_o[`TK_UNIT_COND] || unit_settle_o[`TK_UNIT_LINK] ||
      unit_settle_o[`TK_UNIT_COINC] || unit_settle_o[`TK_UNIT_TRIGGER];

  // Voted control state
  wire [STATE_W-1:0] state_q;
  wire unused_state_mismatch;
  wire [N_SRC-1:0] pending = state_q[ST_PEND+:N_SRC];
  wire safe_seen = state_q[ST_SAFE_SEEN];
  wire [WIN_W-1:0] window_timer = state_q[ST_TIMER+:WIN_W];
  wire [SAFE_CNT_W-1:0] safe_count = state_q[ST_SAFE_CNT+:SAFE_CNT_W];
  wire [CNT_W-1:0] reset_count = state_q[ST_RESETS+:CNT_W];
  wire [CNT_W-1:0] drop_count = state_q[ST_DROPS+:CNT_W];
  wire safe_request = state_q[ST_REQUEST];

  // Raise faults into their pending bits
  wire [N_SRC-1:0] raise = {
    safe_mode_i && !safe_seen,
    l2_ecc_fault_i,
    l1_ecc_fault_i,
    cfg_crc_fault_i,
    cfg_ecc_fault_i,
    timeout
  };

  // Serve the lowest pending source
  wire [N_SRC-1:0] grant = pending & (~pending + 1'b1);
  wire serve = |pending;

  reg [UNIT_W-1:0] serve_unit;
  reg [CAUSE_W-1:0] serve_cause;
  integer s;

  always @* begin
    serve_unit  = {UNIT_W{1'b0}};
    serve_cause = {CAUSE_W{1'b0}};
    for (s = 0; s < NU; s = s + 1) begin
      if (grant[s]) begin
        serve_unit  = serve_unit | s[UNIT_W-1:0];
        serve_cause = serve_cause | `TK_CAUSE_WATCHDOG;
      end
    end
    if (grant[SRC_CFG_ECC]) begin
      serve_unit  = serve_unit | `TK_UNIT_CFG;
      serve_cause = serve_cause | `TK_CAUSE_CFG_ECC;
    end
    if (grant[SRC_CFG_CRC]) begin
      serve_unit  = serve_unit | `TK_UNIT_CFG;
      serve_cause = serve_cause | `TK_CAUSE_CFG_CRC;
    end
    if (grant[SRC_L1_ECC]) begin
      serve_unit  = serve_unit | `TK_UNIT_L1;
      serve_cause = serve_cause | `TK_CAUSE_WEIGHT_ECC;
    end
    if (grant[SRC_L2_ECC]) begin
      serve_unit  = serve_unit | `TK_UNIT_L2;
      serve_cause = serve_cause | `TK_CAUSE_WEIGHT_ECC;
    end
    if (grant[SRC_SAFE]) begin
      serve_unit  = serve_unit | `TK_UNIT_NONE;
      serve_cause = serve_cause | `TK_CAUSE_SAFE_MODE;
    end
  end

  // Fault log
  wire log_full;
  wire log_empty;
  wire [LEVEL_W-1:0] log_level;
  wire [ENTRY_W-1:0] log_head;
  wire log_pop = pop_i && !log_empty;
  wire log_push = serve && (!log_full || log_pop);

  tk_fifo #(
      .WIDTH   (ENTRY_W),
      .DEPTH   (DEPTH),
      .TMR_PTRS(1)
  ) u_log (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (log_push),
      .push_data_i({time_tag_i, serve_cause, serve_unit}),
      .full_o     (log_full),
      .pop_i      (log_pop),
      .pop_data_o (log_head),
      .empty_o    (log_empty),
      .level_o    (log_level)
  );

  // Count dropped faults: a full log, or a source raised again before it was logged
  wire [N_SRC-1:0] merged = raise & pending & ~grant;
  wire full_drop = serve && log_full && !log_pop;
  reg [SRC_CNT_W-1:0] drop_inc;
  reg [SRC_CNT_W-1:0] reset_inc;

  always @* begin
    drop_inc  = {{(SRC_CNT_W - 1) {1'b0}}, full_drop};
    reset_inc = {SRC_CNT_W{1'b0}};
    for (s = 0; s < N_SRC; s = s + 1) begin
      drop_inc = drop_inc + {{(SRC_CNT_W - 1) {1'b0}}, merged[s]};
    end
    for (s = 0; s < NU; s = s + 1) begin
      reset_inc = reset_inc + {{(SRC_CNT_W - 1) {1'b0}}, timeout[s]};
    end
  end

  wire [CNT_W:0] drop_sum = {1'b0, drop_count} + {{(CNT_W + 1 - SRC_CNT_W) {1'b0}}, drop_inc};
  wire [CNT_W-1:0] drop_next = drop_sum[CNT_W] ? {CNT_W{1'b1}} : drop_sum[CNT_W-1:0];
  wire [CNT_W-1:0] resets_next = reset_count + {{(CNT_W - SRC_CNT_W) {1'b0}}, reset_inc};

  // Free-running window timer; a new period starts when it reads zero
  wire [WIN_W:0] timer_inc = {1'b0, window_timer} + 1'b1;
  wire [WIN_W-1:0] timer_next = (timer_inc >= {1'b0, cfg_window_i}) ? {WIN_W{1'b0}} : timer_inc[WIN_W-1:0];
  wire period_start = window_timer == {WIN_W{1'b0}};

  // Count resets per period, request safe mode at the limit
  wire [SAFE_CNT_W-1:0] safe_base = period_start ? {SAFE_CNT_W{1'b0}} : safe_count;
  wire [SAFE_CNT_W:0] safe_sum = {1'b0, safe_base} + {{(SAFE_CNT_W + 1 - SRC_CNT_W) {1'b0}}, reset_inc};
  wire limit_hit = (cfg_limit_i != {LIMIT_W{1'b0}}) && (safe_sum >= {{(SAFE_CNT_W + 1 - LIMIT_W) {1'b0}}, cfg_limit_i});
  wire limit_off = cfg_limit_i == {LIMIT_W{1'b0}};
  wire [SAFE_CNT_W-1:0] safe_count_next = (limit_hit || limit_off) ? {SAFE_CNT_W{1'b0}} : safe_sum[SAFE_CNT_W-1:0];
  wire request_next = limit_hit || cfg_ecc_fault_i || cfg_crc_fault_i;

  wire [N_SRC-1:0] pending_next = (pending & ~grant) | raise;

  tk_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        request_next, drop_next, resets_next, safe_count_next, timer_next, safe_mode_i, pending_next
      }),
      .q_o(state_q),
      .mismatch_o(unused_state_mismatch)
  );

  assign safe_request_o = safe_request;
  assign reset_count_o = reset_count;
  assign fault_overflow_o = drop_count;

  assign fault_valid_o = !log_empty;
  assign fault_unit_o = log_head[0+:UNIT_W];
  assign fault_cause_o = log_head[UNIT_W+:CAUSE_W];
  assign fault_time_o = log_head[UNIT_W+CAUSE_W+:TAG_W];
  assign fault_level_o = log_level;
  assign fault_irq_o = irq_enable_i && !log_empty;

endmodule
