// Channel health monitor

`include "tk_defs.vh"

module tk_health_mon #(
    parameter N_TILES = `TK_N_TILES
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input [2*N_TILES-1:0] ro_pulse_i,
    input [2*N_TILES-1:0] ro_level_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the sweep uses the time base modulo 256
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input [`TK_TAG_W-1:0] time_tag_i,

    input [`TK_HM_WINDOW_W-1:0] cfg_window_i,
    input [`TK_RATE_W-1:0] cfg_hot_on_i,
    input [`TK_RATE_W-1:0] cfg_hot_off_i,
    input [`TK_RATE_W-1:0] cfg_dead_on_i,
    input [`TK_RATE_W-1:0] cfg_dead_off_i,
    input [`TK_RATE_W-1:0] cfg_stuck_i,
    input cfg_automask_en_i,
    input [2*N_TILES*`TK_OVR_W-1:0] cfg_override_i,

    input mask_apply_i,
    output mask_request_o,
    output [2*N_TILES-1:0] ro_mask_o,
    output [2*N_TILES-1:0] hot_o,
    output [2*N_TILES-1:0] dead_o,
    output [2*N_TILES-1:0] stuck_o,
    output [2*N_TILES-1:0] automask_o,

    input rate_rd_req_i,
    input [7:0] rate_rd_addr_i,
    output rate_rd_ack_o,
    output [`TK_RATE_W-1:0] rate_rd_data_o,

    input masklog_pop_i,
    output masklog_valid_o,
    output [7:0] masklog_readout_o,
    output masklog_new_mask_o,
    output [2:0] masklog_cause_o,
    output [`TK_TAG_W-1:0] masklog_time_o,
    output [5:0] masklog_level_o,
    output [`TK_SMALL_CNT_W-1:0] masklog_overflow_o,

    output heartbeat_o
);

  localparam N_RO = 2 * N_TILES;
  localparam AW = (N_RO > 1) ? $clog2(N_RO) : 1;
  localparam IDX_W = 8;
  localparam RATE_W = `TK_RATE_W;
  localparam HIGH_W = 16;
  localparam PRE_W = 8;
  localparam WORD_W = HIGH_W + 2 * RATE_W;
  localparam TAG_W = `TK_TAG_W;
  localparam WIN_W = `TK_HM_WINDOW_W;
  localparam CNT_W = `TK_SMALL_CNT_W;
  localparam LOG_W = IDX_W + 1 + 3 + TAG_W;
  localparam LOG_DEPTH = `TK_MASKLOG_DEPTH;
  localparam LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam INIT_W = 9;

  // RAM word fields
  localparam CUR_LSB = 0;
  localparam LAST_LSB = RATE_W;
  localparam HIGH_LSB = 2 * RATE_W;

  // The first visit after a reset comes one cycle after it, and every phase is then
  // visited once in the next 256 cycles. Those visits take the RAM word as zero
  // because the RAM is not reset, and register reads wait until their write-backs land.
  localparam [INIT_W-1:0] INIT_VISITS = 9'd257;
  localparam [INIT_W-1:0] INIT_DONE = 9'd259;

  localparam [RATE_W-1:0] RATE_MAX = {RATE_W{1'b1}};
  localparam [HIGH_W-1:0] HIGH_MAX = {HIGH_W{1'b1}};
  localparam [PRE_W-1:0] PRE_MAX = {PRE_W{1'b1}};
  localparam [IDX_W-1:0] PHASE_LAST = 8'd255;
  localparam [IDX_W-1:0] N_RO_IDX = N_RO[IDX_W-1:0];

  // Monitor reset: global, or the local reset from the watchdog
  wire hm_rst = !rst_n || local_rst_i;

  // Sweep pointer and its phase, triplicated. The pointer runs on its own and is loaded from
  // the time base only by a reset, so a pointer that has left step with the time base stops the
  // heartbeat until the local reset. The phase is the cycle's time base modulo 256.
  wire [2*IDX_W-1:0] sweep;
  wire [IDX_W-1:0] read_idx = sweep[IDX_W+:IDX_W];
  wire [IDX_W-1:0] sweep_phase = sweep[0+:IDX_W];
  wire [IDX_W-1:0] read_idx_next = local_rst_i ? timebase_i[IDX_W-1:0] + 8'd2 : read_idx + 8'd1;
  wire sweep_in_step = read_idx == timebase_i[IDX_W-1:0] + 8'd1;
  wire unused_sweep_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2 * IDX_W),
      .RESET_VALUE({8'd1, 8'd0})
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({read_idx_next, read_idx}),
      .q_o       (sweep),
      .mismatch_o(unused_sweep_mismatch)
  );

  wire sweep_slot = read_idx < N_RO_IDX;
  wire sweep_end = sweep_phase == PHASE_LAST;

  // Count cycles since the end of the last reset
  reg [INIT_W-1:0] init_count_reg;
  wire init_visit = init_count_reg < INIT_VISITS;
  wire init_done = init_count_reg == INIT_DONE;

  always @(posedge clk) begin
    if (hm_rst) begin
      init_count_reg <= {INIT_W{1'b0}};
    end else if (!init_done) begin
      init_count_reg <= init_count_reg + 9'd1;
    end
  end

  // Register read requests
  reg  hm_busy_reg;
  reg  hm_read_reg;
  reg  hm_zero_reg;
  reg  hm_ack_reg;
  reg  hm_ack_zero_reg;
  wire hm_in_range = rate_rd_addr_i < N_RO_IDX;
  wire hm_issue = rate_rd_req_i && !hm_busy_reg && !sweep_slot && init_done && !hm_rst;

  always @(posedge clk) begin
    if (hm_rst) begin
      hm_busy_reg <= 1'b0;
      hm_read_reg <= 1'b0;
      hm_zero_reg <= 1'b0;
      hm_ack_reg <= 1'b0;
      hm_ack_zero_reg <= 1'b0;
    end else begin
      if (hm_issue) begin
        hm_busy_reg <= 1'b1;
      end else if (hm_ack_reg) begin
        hm_busy_reg <= 1'b0;
      end
      hm_read_reg <= hm_issue;
      hm_zero_reg <= hm_issue && !hm_in_range;
      hm_ack_reg <= hm_read_reg;
      hm_ack_zero_reg <= hm_zero_reg;
    end
  end

  // RAM read port: the sweep in its slots, register reads in the spare ones
  wire ram_rd_en = (sweep_slot && !hm_rst) || (hm_issue && hm_in_range);
  wire [AW-1:0] ram_rd_addr = sweep_slot ? read_idx[AW-1:0] : rate_rd_addr_i[AW-1:0];
  wire [WORD_W-1:0] ram_rd_data;
  reg ram_rd_pending_reg;
  reg [WORD_W-1:0] ram_q_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      ram_rd_pending_reg <= 1'b0;
    end else begin
      ram_rd_pending_reg <= ram_rd_en;
    end
  end

  // Register the macro output before any logic
  always @(posedge clk) begin
    if (ram_rd_pending_reg) begin
      ram_q_reg <= ram_rd_data;
    end
  end

  assign rate_rd_ack_o  = hm_ack_reg;
  assign rate_rd_data_o = hm_ack_zero_reg ? {RATE_W{1'b0}} : ram_q_reg[LAST_LSB+:RATE_W];

  // Sweep counter and window end
  reg [WIN_W-1:0] sweep_count_reg;
  wire [WIN_W:0] sweep_count_inc = {1'b0, sweep_count_reg} + 1'b1;
  wire window_last = sweep_count_inc >= {1'b0, cfg_window_i};

  always @(posedge clk) begin
    if (hm_rst) begin
      sweep_count_reg <= {WIN_W{1'b0}};
    end else if (sweep_end) begin
      sweep_count_reg <= window_last ? {WIN_W{1'b0}} : sweep_count_inc[WIN_W-1:0];
    end
  end

  // Visit stage valid: the RAM word read last cycle is for this phase
  reg visit_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      visit_reg <= 1'b0;
    end else begin
      visit_reg <= sweep_slot;
    end
  end

  // Per-readout state in flops
  reg [PRE_W-1:0] pre_count_reg[0:N_RO-1];
  reg [N_RO-1:0] all_high_reg;
  reg [N_RO-1:0] hot_reg;
  reg [N_RO-1:0] dead_reg;
  reg [N_RO-1:0] stuck_reg;
  wire [N_RO-1:0] staged_reg;
  wire [N_RO-1:0] staged_next;

  // Classification stage signals, declared here for the flag update
  reg class_valid_reg;
  reg [IDX_W-1:0] class_idx_reg;
  reg hot_new;
  reg dead_new;
  reg stuck_new;
  reg staged_new;

  genvar r;
  generate
    for (r = 0; r < N_RO; r = r + 1) begin : g_ro
      wire visit = visit_reg && (sweep_phase == r);
      wire update = class_valid_reg && (class_idx_reg == r);
      wire [PRE_W-1:0] pre_inc = (pre_count_reg[r] == PRE_MAX) ? PRE_MAX : pre_count_reg[r] + 8'd1;

      // Fold pulses between visits, the visit cycle's pulse starts the next sweep
      always @(posedge clk) begin
        if (hm_rst) begin
          pre_count_reg[r] <= {PRE_W{1'b0}};
          all_high_reg[r]  <= 1'b0;
        end else if (visit) begin
          pre_count_reg[r] <= {{(PRE_W - 1) {1'b0}}, ro_pulse_i[r]};
          all_high_reg[r]  <= ro_level_i[r];
        end else begin
          if (ro_pulse_i[r]) begin
            pre_count_reg[r] <= pre_inc;
          end
          all_high_reg[r] <= all_high_reg[r] && ro_level_i[r];
        end
      end

      // Classification flags
      always @(posedge clk) begin
        if (hm_rst) begin
          hot_reg[r]   <= 1'b0;
          dead_reg[r]  <= 1'b0;
          stuck_reg[r] <= 1'b0;
        end else if (update) begin
          hot_reg[r]   <= hot_new;
          dead_reg[r]  <= dead_new;
          stuck_reg[r] <= stuck_new;
        end
      end

      // Staged mask survives a local reset, like the active auto-mask
      assign staged_next[r] = (update && !local_rst_i) ? staged_new : staged_reg[r];
    end
  endgenerate

  // Triplicate the staged mask, because an upset in it would request a mask update
  wire unused_staged_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_RO)
  ) u_staged (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (staged_next),
      .q_o       (staged_reg),
      .mismatch_o(unused_staged_mismatch)
  );

  // Select the visited readout
  reg [PRE_W-1:0] visit_pre;
  reg visit_all_high;
  reg visit_hot;
  reg visit_dead;
  reg visit_staged;
  reg [`TK_OVR_W-1:0] visit_override;
  integer i;

  always @* begin
    visit_pre = {PRE_W{1'b0}};
    visit_all_high = 1'b0;
    visit_hot = 1'b0;
    visit_dead = 1'b0;
    visit_staged = 1'b0;
    visit_override = {`TK_OVR_W{1'b0}};
    for (i = 0; i < N_RO; i = i + 1) begin
      if (sweep_phase == i[IDX_W-1:0]) begin
        visit_pre = visit_pre | pre_count_reg[i];
        visit_all_high = visit_all_high | all_high_reg[i];
        visit_hot = visit_hot | hot_reg[i];
        visit_dead = visit_dead | dead_reg[i];
        visit_staged = visit_staged | staged_reg[i];
        visit_override = visit_override | cfg_override_i[`TK_OVR_W*i+:`TK_OVR_W];
      end
    end
  end

  // Visit stage registers
  reg add_valid_reg;
  reg [IDX_W-1:0] add_idx_reg;
  reg add_fresh_reg;
  reg [PRE_W-1:0] add_pre_reg;
  reg add_all_high_reg;
  reg add_hot_reg;
  reg add_dead_reg;
  reg add_staged_reg;
  reg [`TK_OVR_W-1:0] add_override_reg;
  reg add_enable_reg;
  reg add_last_reg;
  reg [TAG_W-1:0] add_time_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      add_valid_reg <= 1'b0;
    end else begin
      add_valid_reg <= visit_reg;
    end
  end

  always @(posedge clk) begin
    if (visit_reg) begin
      add_idx_reg <= sweep_phase;
      add_fresh_reg <= init_visit;
      add_pre_reg <= visit_pre;
      add_all_high_reg <= visit_all_high;
      add_hot_reg <= visit_hot;
      add_dead_reg <= visit_dead;
      add_staged_reg <= visit_staged;
      add_override_reg <= visit_override;
      add_enable_reg <= cfg_automask_en_i;
      add_last_reg <= window_last;
      add_time_reg <= time_tag_i;
    end
  end

  // Add the pre-count to the window count, step the high time. Split the
  // saturating add at the pre-count width, so the low carry only selects the
  // upper bits or their increment, and apply the fresh start last, so it
  // stays off the carry chain.
  wire [RATE_W-1:0] word_count = ram_q_reg[CUR_LSB+:RATE_W];
  wire [PRE_W:0] low_sum = {1'b0, word_count[PRE_W-1:0]} + {1'b0, add_pre_reg};
  wire [RATE_W-PRE_W-1:0] upper = word_count[RATE_W-1:PRE_W];
  wire [RATE_W-PRE_W-1:0] upper_inc = upper + 1'b1;
  wire upper_full = &upper;
  reg [RATE_W-1:0] add_count;

  always @* begin
    if (add_fresh_reg) begin
      add_count = {{(RATE_W - PRE_W) {1'b0}}, add_pre_reg};
    end else if (!low_sum[PRE_W]) begin
      add_count = {upper, low_sum[PRE_W-1:0]};
    end else if (upper_full) begin
      add_count = RATE_MAX;
    end else begin
      add_count = {upper_inc, low_sum[PRE_W-1:0]};
    end
  end

  wire [HIGH_W-1:0] add_high_old = ram_q_reg[HIGH_LSB+:HIGH_W];
  wire [HIGH_W-1:0] add_high_inc = (add_high_old == HIGH_MAX) ? HIGH_MAX : add_high_old + 16'd1;
  wire [HIGH_W-1:0] add_high_step = add_fresh_reg ? {{(HIGH_W - 1) {1'b0}}, 1'b1} : add_high_inc;
  wire [HIGH_W-1:0] add_high = add_all_high_reg ? add_high_step : {HIGH_W{1'b0}};
  wire [RATE_W-1:0] add_last = add_fresh_reg ? {RATE_W{1'b0}} : ram_q_reg[LAST_LSB+:RATE_W];

  // Classification stage registers
  reg [RATE_W-1:0] class_count_reg;
  reg [RATE_W-1:0] class_prev_last_reg;
  reg [HIGH_W-1:0] class_high_reg;
  reg class_hot_reg;
  reg class_dead_reg;
  reg class_staged_reg;
  reg [`TK_OVR_W-1:0] class_override_reg;
  reg class_enable_reg;
  reg class_last_reg;
  reg [TAG_W-1:0] class_time_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      class_valid_reg <= 1'b0;
    end else begin
      class_valid_reg <= add_valid_reg;
    end
  end

  always @(posedge clk) begin
    if (add_valid_reg) begin
      class_idx_reg <= add_idx_reg;
      class_count_reg <= add_count;
      class_prev_last_reg <= add_last;
      class_high_reg <= add_high;
      class_hot_reg <= add_hot_reg;
      class_dead_reg <= add_dead_reg;
      class_staged_reg <= add_staged_reg;
      class_override_reg <= add_override_reg;
      class_enable_reg <= add_enable_reg;
      class_last_reg <= add_last_reg;
      class_time_reg <= add_time_reg;
    end
  end

  // Classify: hot at once, hot-off and dead at window ends, stuck every visit
  wire hot_on_hit = class_count_reg >= cfg_hot_on_i;
  wire hot_off_hit = class_count_reg < cfg_hot_off_i;
  wire dead_on_hit = class_count_reg < cfg_dead_on_i;
  wire dead_off_hit = class_count_reg >= cfg_dead_off_i;
  wire [RATE_W-1:0] high_time = {class_high_reg, 8'h00};

  always @* begin
    hot_new  = (class_hot_reg || hot_on_hit) && !(class_last_reg && hot_off_hit);
    dead_new = class_dead_reg;
    if (class_last_reg) begin
      if (dead_on_hit) begin
        dead_new = 1'b1;
      end else if (dead_off_hit) begin
        dead_new = 1'b0;
      end
    end
    stuck_new = high_time >= cfg_stuck_i;
    staged_new = class_enable_reg && (class_override_reg == `TK_OVR_AUTO) &&
        (hot_new || dead_new || stuck_new);
  end

  // Write the visit back
  wire ram_wr_en = class_valid_reg;
  wire [WORD_W-1:0] ram_wr_data = {
    class_high_reg,
    class_last_reg ? class_count_reg : class_prev_last_reg,
    class_last_reg ? {RATE_W{1'b0}} : class_count_reg
  };

  tk_ram_1r1w #(
      .DEPTH(N_RO),
      .WIDTH(WORD_W)
  ) u_rate_ram (
      .clk      (clk),
      .rd_en_i  (ram_rd_en),
      .rd_addr_i(ram_rd_addr),
      .rd_data_o(ram_rd_data),
      .wr_en_i  (ram_wr_en),
      .wr_addr_i(class_idx_reg[AW-1:0]),
      .wr_data_i(ram_wr_data)
  );

  // Active auto-mask, loaded only by the commit engine
  wire [N_RO-1:0] automask;
  wire unused_automask_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_RO)
  ) u_automask (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (mask_apply_i),
      .d_i       (staged_reg),
      .q_o       (automask),
      .mismatch_o(unused_automask_mismatch)
  );

  // Request a mask update at a sweep end while staged and active differ. The request is
  // triplicated because an upset would start a commit sequence.
  wire mask_request;
  wire mask_differs = |(staged_reg ^ automask);
  reg  mask_request_next;
  wire unused_request_mismatch;

  always @* begin
    if (hm_rst) begin
      mask_request_next = 1'b0;
    end else if (sweep_end) begin
      mask_request_next = mask_differs && !mask_apply_i;
    end else if (mask_apply_i) begin
      mask_request_next = 1'b0;
    end else begin
      mask_request_next = mask_request;
    end
  end

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mask_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mask_request_next),
      .q_o       (mask_request),
      .mismatch_o(unused_request_mismatch)
  );

  assign mask_request_o = mask_request;

  // Effective mask with the ground override
  generate
    for (r = 0; r < N_RO; r = r + 1) begin : g_mask
      wire [`TK_OVR_W-1:0] override = cfg_override_i[`TK_OVR_W*r+:`TK_OVR_W];
      assign ro_mask_o[r] = (override == `TK_OVR_FORCE_OFF) ||
          ((override == `TK_OVR_AUTO) && automask[r]);
    end
  endgenerate

  assign hot_o = hot_reg;
  assign dead_o = dead_reg;
  assign stuck_o = stuck_reg;
  assign automask_o = automask;

  // Log every change of a staged bit
  reg log_push_reg;
  reg [LOG_W-1:0] log_entry_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      log_push_reg <= 1'b0;
    end else begin
      log_push_reg <= class_valid_reg && (staged_new != class_staged_reg);
    end
  end

  always @(posedge clk) begin
    if (class_valid_reg) begin
      log_entry_reg <= {class_time_reg, stuck_new, dead_new, hot_new, staged_new, class_idx_reg};
    end
  end

  wire log_full;
  wire log_empty;
  wire [LEVEL_W-1:0] log_level;
  wire [LOG_W-1:0] log_head;
  wire log_pop = masklog_pop_i && !log_empty;
  wire log_push = log_push_reg && (!log_full || log_pop);
  wire log_drop = log_push_reg && log_full && !log_pop;

  tk_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk        (clk),
      .rst_n      (!hm_rst),
      .push_i     (log_push),
      .push_data_i(log_entry_reg),
      .full_o     (log_full),
      .pop_i      (log_pop),
      .pop_data_o (log_head),
      .empty_o    (log_empty),
      .level_o    (log_level)
  );

  // Count dropped log entries, saturating
  reg [CNT_W-1:0] log_overflow_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      log_overflow_reg <= {CNT_W{1'b0}};
    end else if (log_drop && (log_overflow_reg != {CNT_W{1'b1}})) begin
      log_overflow_reg <= log_overflow_reg + 16'd1;
    end
  end

  assign masklog_valid_o = !log_empty;
  assign masklog_readout_o = log_head[0+:IDX_W];
  assign masklog_new_mask_o = log_head[IDX_W];
  assign masklog_cause_o = log_head[IDX_W+1+:3];
  assign masklog_time_o = log_head[IDX_W+4+:TAG_W];
  assign masklog_level_o = log_level;
  assign masklog_overflow_o = log_overflow_reg;

  // Beat every 32 cycles while the sweep is in step
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (hm_rst) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (sweep_phase[4:0] == 5'd0) && sweep_in_step;
    end
  end

  assign heartbeat_o = heartbeat_reg;

endmodule
