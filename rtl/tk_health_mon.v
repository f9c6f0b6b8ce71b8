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
    input cond_settle_i,
    /* verilator lint_off UNUSEDSIGNAL */  // the sweep uses the time base modulo 512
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
    output masklog_uncorr_o,
    output masklog_scrubbed_o,
    output [2:0] rate_corrected_o,

    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam N_RO = 2 * N_TILES;
  localparam AW = (N_RO > 1) ? $clog2(N_RO) : 1;
  localparam IDX_W = 8;
  localparam RATE_W = `TK_RATE_W;
  localparam HIGH_W = 16;
  localparam PRE_W = 8;
  localparam TAG_W = `TK_TAG_W;
  localparam WIN_W = `TK_HM_WINDOW_W;
  localparam OVR_W = `TK_OVR_W;
  localparam LOG_W = IDX_W + 1 + 3 + TAG_W;
  localparam INIT_W = 9;

  // Rate words: the count with its incomplete mark, the last count and the high time
  localparam COUNT_DATA_W = RATE_W + 1;

  // The first visit after a reset comes one cycle after it, and every phase is then
  // visited once in the next 256 cycles. Register reads wait until their write-backs land.
  localparam [INIT_W-1:0] INIT_VISITS = 9'd257;
  localparam [INIT_W-1:0] INIT_DONE = 9'd259;

  localparam [RATE_W-1:0] RATE_MAX = {RATE_W{1'b1}};
  localparam [HIGH_W-1:0] HIGH_MAX = {HIGH_W{1'b1}};
  localparam [IDX_W-1:0] PHASE_LAST = 8'd255;
  localparam [IDX_W-1:0] N_RO_IDX = N_RO[IDX_W-1:0];

  // Monitor reset: global, or the local reset from the watchdog
  wire hm_rst = !rst_n || local_rst_i;

  // Sweep pointer and its phase, triplicated. The pointer reads the RAM two cycles ahead of
  // the visit and runs on its own. It is loaded from the time base only by a reset, so a
  // pointer that has left step with the time base stops the heartbeat until the local reset.
  wire [2*IDX_W-1:0] sweep;
  wire [IDX_W-1:0] read_idx = sweep[IDX_W+:IDX_W];
  wire [IDX_W-1:0] sweep_phase = sweep[0+:IDX_W];
  wire [IDX_W-1:0] read_idx_next = local_rst_i ? timebase_i[IDX_W-1:0] + 8'd3 : read_idx + 8'd1;
  wire [IDX_W-1:0] phase_next = read_idx - 8'd1;
  wire sweep_in_step = read_idx == timebase_i[IDX_W-1:0] + 8'd2;
  wire sweep_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2 * IDX_W),
      .RESET_VALUE({8'd2, 8'd0})
  ) u_sweep (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({read_idx_next, phase_next}),
      .q_o       (sweep),
      .mismatch_o(sweep_mismatch)
  );

  wire sweep_slot = read_idx < N_RO_IDX;
  wire sweep_end = sweep_phase == PHASE_LAST;

  // Control triplet: cycles since the reset, sweep counter, whether this sweep ends a
  // window, and whether the rate memory holds words written since the global reset
  localparam CT_INIT = 0;
  localparam CT_SWEEP = CT_INIT + INIT_W;
  localparam CT_LAST = CT_SWEEP + WIN_W;
  localparam CT_WARM = CT_LAST + 1;
  localparam CONTROL_W = CT_WARM + 1;

  wire [CONTROL_W-1:0] control_q;
  wire [INIT_W-1:0] init_count = control_q[CT_INIT+:INIT_W];
  wire [WIN_W-1:0] sweep_count = control_q[CT_SWEEP+:WIN_W];
  wire window_last = control_q[CT_LAST];
  wire warm = control_q[CT_WARM];
  wire init_visit = init_count < INIT_VISITS;
  wire init_done = init_count == INIT_DONE;
  wire control_mismatch;

  // Return a >= b through a log-depth tree, so HM_WINDOW meets few gates
  function automatic at_least(input [WIN_W:0] a, input [WIN_W:0] b);
    reg [WIN_W:0] greater;
    reg [WIN_W:0] equal;
    integer step;
    integer bit_index;
    begin
      greater = a & ~b;
      equal   = ~(a ^ b);
      for (step = 1; step < WIN_W + 1; step = step * 2) begin
        for (bit_index = 0; bit_index + step < WIN_W + 1; bit_index = bit_index + 2 * step) begin
          greater[bit_index] = greater[bit_index+step] | (equal[bit_index+step] & greater[bit_index]);
          equal[bit_index] = equal[bit_index+step] & equal[bit_index];
        end
      end
      at_least = greater[0] | equal[0];
    end
  endfunction

  // Hold the sweep count plus one and plus two in their own triplet, so the carry chains
  // stay off the reset and HM_WINDOW paths. The count changes only at a sweep end or a
  // reset, and the next sweep end is 256 cycles away, by when both sums have caught up. The
  // monitor reset loads the sums of a zero count in the same edge that clears the count.
  localparam [2*WIN_W:0] SUMS_RESET = {{(WIN_W - 1) {1'b0}}, 2'd2, {(WIN_W - 1) {1'b0}}, 1'b1};

  wire [2*WIN_W:0] sums_q;
  wire [WIN_W-1:0] sweep_count_inc = sums_q[0+:WIN_W];
  wire [WIN_W:0] sweep_count_inc2 = sums_q[WIN_W+:WIN_W+1];
  wire sums_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2 * WIN_W + 1),
      .RESET_VALUE(SUMS_RESET)
  ) u_sums (
      .clk       (clk),
      .rst_n     (!hm_rst),
      .load_i    (1'b1),
      .d_i       ({{1'b0, sweep_count} + {{(WIN_W - 1) {1'b0}}, 2'd2}, sweep_count + 1'b1}),
      .q_o       (sums_q),
      .mismatch_o(sums_mismatch)
  );

  // Step the sweep counter at the sweep end and decide the next sweep with the HM_WINDOW of
  // that cycle, so every visit of a sweep agrees
  wire [WIN_W-1:0] sweep_count_after = window_last ? {WIN_W{1'b0}} : sweep_count_inc;
  wire window_one = cfg_window_i <= {{(WIN_W - 1) {1'b0}}, 1'b1};
  wire window_last_after = window_last ? window_one : at_least(
      sweep_count_inc2, {1'b0, cfg_window_i}
  );
  wire [WIN_W-1:0] sweep_count_base = hm_rst ? {WIN_W{1'b0}} : sweep_count_after;
  wire window_last_base = hm_rst ? window_one : window_last_after;
  wire [INIT_W-1:0] init_next = hm_rst ? {INIT_W{1'b0}} :
      (init_done ? init_count : init_count + 9'd1);
  wire [WIN_W-1:0] sweep_count_next = (hm_rst || sweep_end) ? sweep_count_base : sweep_count;
  wire window_last_next = (hm_rst || sweep_end) ? window_last_base : window_last;
  wire warm_next = warm || init_done;

  tk_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({warm_next, window_last_next, sweep_count_next, init_next}),
      .q_o       (control_q),
      .mismatch_o(control_mismatch)
  );

  // Stage valids and indices of the visit pipeline, declared here for the read hold, the
  // write-back and the flag update
  wire add_valid_reg;
  wire [IDX_W-1:0] add_idx_reg;
  wire class_valid_reg;
  wire [IDX_W-1:0] class_idx_reg;

  // Front triplet: the visit valid and the register read pipeline
  localparam FR_VISIT = 0;
  localparam FR_BUSY = 1;
  localparam FR_READ = 2;
  localparam FR_DECODE = 3;
  localparam FR_ACK = 4;
  localparam FR_ZERO = 5;
  localparam FR_DECODE_ZERO = 6;
  localparam FR_ACK_ZERO = 7;
  localparam FRONT_W = 8;

  wire [FRONT_W-1:0] front_q;
  wire visit_reg = front_q[FR_VISIT];
  wire hm_busy_reg = front_q[FR_BUSY];
  wire hm_read_reg = front_q[FR_READ];
  wire hm_decode_reg = front_q[FR_DECODE];
  wire hm_ack_reg = front_q[FR_ACK];
  wire hm_zero_reg = front_q[FR_ZERO];
  wire hm_decode_zero_reg = front_q[FR_DECODE_ZERO];
  wire hm_ack_zero_reg = front_q[FR_ACK_ZERO];
  wire hm_in_range = rate_rd_addr_i < N_RO_IDX;

  // Hold a register read while a visit of its readout is in cycles v to v + 2, because a read
  // issued there takes the word from before the write-back and answers after v + 3. One issued
  // at v - 1 answers at v + 2, when the old word is still the one due.
  wire hm_visit_hit = visit_reg && (sweep_phase == rate_rd_addr_i);
  wire hm_add_hit = add_valid_reg && (add_idx_reg == rate_rd_addr_i);
  wire hm_class_hit = class_valid_reg && (class_idx_reg == rate_rd_addr_i);
  wire hm_in_flight = hm_visit_hit || hm_add_hit || hm_class_hit;
  wire hm_issue = rate_rd_req_i && !hm_busy_reg && !sweep_slot && !hm_in_flight && init_done &&
      !hm_rst;
  wire front_mismatch;
  reg [FRONT_W-1:0] front_next;

  always @* begin
    front_next = {FRONT_W{1'b0}};
    if (!hm_rst) begin
      front_next[FR_VISIT] = phase_next < N_RO_IDX;
      front_next[FR_BUSY] = hm_issue || (hm_busy_reg && !hm_ack_reg);
      front_next[FR_READ] = hm_issue;
      front_next[FR_DECODE] = hm_read_reg;
      front_next[FR_ACK] = hm_decode_reg;
      front_next[FR_ZERO] = hm_issue && !hm_in_range;
      front_next[FR_DECODE_ZERO] = hm_zero_reg;
      front_next[FR_ACK_ZERO] = hm_decode_zero_reg;
    end
  end

  tk_tmr_reg #(
      .WIDTH(FRONT_W)
  ) u_front (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (front_next),
      .q_o       (front_q),
      .mismatch_o(front_mismatch)
  );

  // Rate memory: the sweep reads in its slots, register reads in the spare ones. The sweep
  // also reads during a local reset, because the first visits after it need the kept words.
  wire ram_rd_en = sweep_slot || (hm_issue && hm_in_range);
  wire [AW-1:0] ram_rd_addr = sweep_slot ? read_idx[AW-1:0] : rate_rd_addr_i[AW-1:0];
  wire [COUNT_DATA_W-1:0] dec_count;
  wire [RATE_W-1:0] dec_last;
  wire [HIGH_W-1:0] dec_high;
  wire [2:0] dec_double;
  wire [2:0] dec_single;
  wire dec_stale;
  wire ram_wr_en;
  wire [COUNT_DATA_W-1:0] wr_count;
  wire [RATE_W-1:0] wr_last;
  wire [HIGH_W-1:0] wr_high;
  wire rate_mismatch;

  tk_health_rate #(
      .DEPTH(N_RO)
  ) u_rate (
      .clk         (clk),
      .rst_n       (rst_n),
      .rd_en_i     (ram_rd_en),
      .rd_addr_i   (ram_rd_addr),
      .rd_index_i  (hm_decode_reg ? rate_rd_addr_i : sweep_phase),
      .rd_sweep_i  (!timebase_i[IDX_W]),
      .count_o     (dec_count),
      .last_o      (dec_last),
      .high_o      (dec_high),
      .double_err_o(dec_double),
      .single_err_o(dec_single),
      .stale_o     (dec_stale),
      .wr_en_i     (ram_wr_en),
      .wr_addr_i   (class_idx_reg[AW-1:0]),
      .wr_index_i  (class_idx_reg),
      .wr_sweep_i  (timebase_i[IDX_W]),
      .wr_count_i  (wr_count),
      .wr_last_i   (wr_last),
      .wr_high_i   (wr_high),
      .mismatch_o  (rate_mismatch)
  );

  // Register read data, triplicated
  wire [RATE_W-1:0] read_data;
  wire read_mismatch;

  tk_tmr_reg #(
      .WIDTH(RATE_W)
  ) u_read (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (hm_decode_reg),
      .d_i       (hm_decode_zero_reg ? {RATE_W{1'b0}} : dec_last),
      .q_o       (read_data),
      .mismatch_o(read_mismatch)
  );

  assign rate_rd_ack_o  = hm_ack_reg;
  assign rate_rd_data_o = hm_ack_zero_reg ? {RATE_W{1'b0}} : read_data;

  // Per-readout state, triplicated in each readout
  wire [N_RO*PRE_W-1:0] pre_count;
  wire [N_RO-1:0] all_high;
  wire [N_RO-1:0] hot;
  wire [N_RO-1:0] dead;
  wire [N_RO-1:0] stuck;
  wire [N_RO-1:0] ro_mismatch;
  wire [N_RO-1:0] staged_reg;
  wire [N_RO-1:0] staged_next;

  // Classification stage signals, declared here for the flag update
  reg hot_new;
  reg dead_new;
  reg stuck_new;
  reg staged_new;

  genvar ro;
  generate
    for (ro = 0; ro < N_RO; ro = ro + 1) begin : g_ro
      wire visit = visit_reg && (sweep_phase == ro);
      wire update = class_valid_reg && (class_idx_reg == ro) && !hm_rst;

      tk_health_ro u_ro (
          .clk         (clk),
          .rst_n       (rst_n),
          .local_rst_i (local_rst_i),
          .pulse_i     (ro_pulse_i[ro]),
          .level_i     (ro_level_i[ro]),
          .level_hold_i(cond_settle_i),
          .visit_i     (visit),
          .update_i    (update),
          .hot_i       (hot_new),
          .dead_i      (dead_new),
          .stuck_i     (stuck_new),
          .pre_count_o (pre_count[PRE_W*ro+:PRE_W]),
          .all_high_o  (all_high[ro]),
          .hot_o       (hot[ro]),
          .dead_o      (dead[ro]),
          .stuck_o     (stuck[ro]),
          .mismatch_o  (ro_mismatch[ro])
      );

      // Staged mask survives a local reset, like the active auto-mask
      assign staged_next[ro] = update ? staged_new : staged_reg[ro];
    end
  endgenerate

  // Triplicate the staged mask, because an upset in it would request a mask update
  wire staged_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_RO)
  ) u_staged (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (staged_next),
      .q_o       (staged_reg),
      .mismatch_o(staged_mismatch)
  );

  // Select the visited readout
  reg [PRE_W-1:0] visit_pre;
  reg visit_all_high;
  reg visit_hot;
  reg visit_dead;
  reg visit_stuck;
  reg visit_staged;
  reg [OVR_W-1:0] visit_override;
  integer i;

  always @* begin
    visit_pre = {PRE_W{1'b0}};
    visit_all_high = 1'b0;
    visit_hot = 1'b0;
    visit_dead = 1'b0;
    visit_stuck = 1'b0;
    visit_staged = 1'b0;
    visit_override = {OVR_W{1'b0}};
    for (i = 0; i < N_RO; i = i + 1) begin
      if (sweep_phase == i[IDX_W-1:0]) begin
        visit_pre = visit_pre | pre_count[PRE_W*i+:PRE_W];
        visit_all_high = visit_all_high | all_high[i];
        visit_hot = visit_hot | hot[i];
        visit_dead = visit_dead | dead[i];
        visit_stuck = visit_stuck | stuck[i];
        visit_staged = visit_staged | staged_reg[i];
        visit_override = visit_override | cfg_override_i[OVR_W*i+:OVR_W];
      end
    end
  end

  // Visit stage, triplicated
  localparam AD_IDX = 0;
  localparam AD_FRESH = AD_IDX + IDX_W;
  localparam AD_WARM = AD_FRESH + 1;
  localparam AD_PRE = AD_WARM + 1;
  localparam AD_ALL_HIGH = AD_PRE + PRE_W;
  localparam AD_HOT = AD_ALL_HIGH + 1;
  localparam AD_DEAD = AD_HOT + 1;
  localparam AD_STUCK = AD_DEAD + 1;
  localparam AD_STAGED = AD_STUCK + 1;
  localparam AD_OVERRIDE = AD_STAGED + 1;
  localparam AD_ENABLE = AD_OVERRIDE + OVR_W;
  localparam AD_LAST = AD_ENABLE + 1;
  localparam AD_TIME = AD_LAST + 1;
  localparam AD_COUNT = AD_TIME + TAG_W;
  localparam AD_PREV_LAST = AD_COUNT + COUNT_DATA_W;
  localparam AD_HIGH = AD_PREV_LAST + RATE_W;
  localparam AD_DOUBLE = AD_HIGH + HIGH_W;
  localparam AD_STALE = AD_DOUBLE + 3;
  localparam AD_SINGLE = AD_STALE + 1;
  localparam ADD_W = AD_SINGLE + 3;

  wire [ADD_W-1:0] add_q;
  wire add_mismatch;

  tk_tmr_reg #(
      .WIDTH(ADD_W)
  ) u_add (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(visit_reg),
      .d_i({
        dec_single,
        dec_stale,
        dec_double,
        dec_high,
        dec_last,
        dec_count,
        time_tag_i,
        window_last,
        cfg_automask_en_i,
        visit_override,
        visit_staged,
        visit_stuck,
        visit_dead,
        visit_hot,
        visit_all_high,
        visit_pre,
        warm,
        init_visit,
        sweep_phase
      }),
      .q_o(add_q),
      .mismatch_o(add_mismatch)
  );

  assign add_idx_reg = add_q[AD_IDX+:IDX_W];
  wire add_fresh_reg = add_q[AD_FRESH];
  wire add_warm_reg = add_q[AD_WARM];
  wire [PRE_W-1:0] add_pre_reg = add_q[AD_PRE+:PRE_W];
  wire add_all_high_reg = add_q[AD_ALL_HIGH];
  wire add_hot_reg = add_q[AD_HOT];
  wire add_dead_reg = add_q[AD_DEAD];
  wire add_stuck_reg = add_q[AD_STUCK];
  wire add_staged_reg = add_q[AD_STAGED];
  wire [OVR_W-1:0] add_override_reg = add_q[AD_OVERRIDE+:OVR_W];
  wire add_enable_reg = add_q[AD_ENABLE];
  wire add_last_reg = add_q[AD_LAST];
  wire [TAG_W-1:0] add_time_reg = add_q[AD_TIME+:TAG_W];
  wire [RATE_W-1:0] word_count = add_q[AD_COUNT+:RATE_W];
  wire word_incomplete = add_q[AD_COUNT+RATE_W];
  wire [RATE_W-1:0] word_last = add_q[AD_PREV_LAST+:RATE_W];
  wire [HIGH_W-1:0] word_high = add_q[AD_HIGH+:HIGH_W];
  wire [2:0] word_double = add_q[AD_DOUBLE+:3];
  wire word_stale = add_q[AD_STALE];
  wire [2:0] word_single = add_q[AD_SINGLE+:3];

  // The first visits after the global reset ignore the words, which were never written
  // A stale record is expected only at the first visit after a local reset, whose last visit
  // may have been lost in the reset
  wire add_cold = add_fresh_reg && !add_warm_reg;
  wire record_stale = word_stale && !add_fresh_reg;
  wire count_bad = (word_double[0] || record_stale) && !add_cold;
  wire last_bad = (word_double[1] || record_stale) && !add_cold;
  wire high_bad = (word_double[2] || record_stale) && !add_cold;
  wire count_restart = add_fresh_reg || count_bad;

  // Keep the corrected words for the count at their write-back. Every word read counts, used
  // or overwritten, so that each upset of a stored word counts once.
  wire add_counted = !add_cold && !record_stale;
  wire [2:0] add_corrected = {3{add_counted}} & word_single & ~word_double;

  // Add the pre-count to the window count, step the high time. Split the
  // saturating add at the pre-count width, so the low carry only selects the
  // upper bits or their increment, and apply the restart last, so it
  // stays off the carry chain.
  wire [PRE_W:0] low_sum = {1'b0, word_count[PRE_W-1:0]} + {1'b0, add_pre_reg};
  wire [RATE_W-PRE_W-1:0] upper = word_count[RATE_W-1:PRE_W];
  wire [RATE_W-PRE_W-1:0] upper_inc = upper + 1'b1;
  wire upper_full = &upper;
  reg [RATE_W-1:0] add_count;

  always @* begin
    if (count_restart) begin
      add_count = {{(RATE_W - PRE_W) {1'b0}}, add_pre_reg};
    end else if (!low_sum[PRE_W]) begin
      add_count = {upper, low_sum[PRE_W-1:0]};
    end else if (upper_full) begin
      add_count = RATE_MAX;
    end else begin
      add_count = {upper_inc, low_sum[PRE_W-1:0]};
    end
  end

  // A restart after a local reset or an uncorrectable count marks the window incomplete
  wire add_incomplete = add_cold ? 1'b0 : (count_restart || word_incomplete);

  // Step the stored high time
  wire [HIGH_W-1:0] word_high_inc = (word_high == HIGH_MAX) ? HIGH_MAX : word_high + 1'b1;

  // An uncorrectable high time restarts from the stuck flag, so it changes no flag
  reg [HIGH_W-1:0] add_high_old;
  reg [HIGH_W-1:0] add_high_inc;

  always @* begin
    if (add_cold) begin
      add_high_old = {HIGH_W{1'b0}};
      add_high_inc = {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else if (high_bad) begin
      add_high_old = add_stuck_reg ? HIGH_MAX : {HIGH_W{1'b0}};
      add_high_inc = add_stuck_reg ? HIGH_MAX : {{(HIGH_W - 1) {1'b0}}, 1'b1};
    end else begin
      add_high_old = word_high;
      add_high_inc = word_high_inc;
    end
  end

  wire [HIGH_W-1:0] add_high_step = add_fresh_reg ? add_high_old : add_high_inc;
  wire [HIGH_W-1:0] add_high = (add_all_high_reg && !add_cold) ? add_high_step : {HIGH_W{1'b0}};
  wire [RATE_W-1:0] add_last = (add_cold || last_bad) ? {RATE_W{1'b0}} : word_last;

  // Classification stage, triplicated
  localparam CL_IDX = 0;
  localparam CL_COUNT = CL_IDX + IDX_W;
  localparam CL_INCOMPLETE = CL_COUNT + RATE_W;
  localparam CL_PREV_LAST = CL_INCOMPLETE + 1;
  localparam CL_HIGH = CL_PREV_LAST + RATE_W;
  localparam CL_HOT = CL_HIGH + HIGH_W;
  localparam CL_DEAD = CL_HOT + 1;
  localparam CL_STAGED = CL_DEAD + 1;
  localparam CL_OVERRIDE = CL_STAGED + 1;
  localparam CL_ENABLE = CL_OVERRIDE + OVR_W;
  localparam CL_LAST = CL_ENABLE + 1;
  localparam CL_TIME = CL_LAST + 1;
  localparam CL_CORRECTED = CL_TIME + TAG_W;
  localparam CLASS_W = CL_CORRECTED + 3;

  wire [CLASS_W-1:0] class_q;
  wire class_mismatch;

  tk_tmr_reg #(
      .WIDTH(CLASS_W)
  ) u_class (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(add_valid_reg),
      .d_i({
        add_corrected,
        add_time_reg,
        add_last_reg,
        add_enable_reg,
        add_override_reg,
        add_staged_reg,
        add_dead_reg,
        add_hot_reg,
        add_high,
        add_last,
        add_incomplete,
        add_count,
        add_idx_reg
      }),
      .q_o(class_q),
      .mismatch_o(class_mismatch)
  );

  assign class_idx_reg = class_q[CL_IDX+:IDX_W];
  wire [RATE_W-1:0] class_count_reg = class_q[CL_COUNT+:RATE_W];
  wire class_incomplete_reg = class_q[CL_INCOMPLETE];
  wire [RATE_W-1:0] class_prev_last_reg = class_q[CL_PREV_LAST+:RATE_W];
  wire [HIGH_W-1:0] class_high_reg = class_q[CL_HIGH+:HIGH_W];
  wire class_hot_reg = class_q[CL_HOT];
  wire class_dead_reg = class_q[CL_DEAD];
  wire class_staged_reg = class_q[CL_STAGED];
  wire [OVR_W-1:0] class_override_reg = class_q[CL_OVERRIDE+:OVR_W];
  wire class_enable_reg = class_q[CL_ENABLE];
  wire class_last_reg = class_q[CL_LAST];
  wire [TAG_W-1:0] class_time_reg = class_q[CL_TIME+:TAG_W];
  wire [2:0] class_corrected_reg = class_q[CL_CORRECTED+:3];

  // Classify: hot at once, hot-off and dead at the ends of complete windows, stuck every visit
  wire hot_on_hit = class_count_reg >= cfg_hot_on_i;
  wire hot_off_hit = class_count_reg < cfg_hot_off_i;
  wire dead_on_hit = class_count_reg < cfg_dead_on_i;
  wire dead_off_hit = class_count_reg >= cfg_dead_off_i;
  wire window_decides = class_last_reg && !class_incomplete_reg;
  wire [RATE_W-1:0] high_time = {class_high_reg, 8'h00};

  always @* begin
    hot_new  = (class_hot_reg || hot_on_hit) && !(window_decides && hot_off_hit);
    dead_new = class_dead_reg;
    if (window_decides) begin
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
  assign wr_count = class_last_reg ? {COUNT_DATA_W{1'b0}} : {class_incomplete_reg, class_count_reg};
  assign wr_last = class_last_reg ? class_count_reg : class_prev_last_reg;
  assign wr_high = class_high_reg;
  assign ram_wr_en = class_valid_reg && !hm_rst;

  // Count a corrected word with its write-back, so a visit voided by a reset counts nothing
  assign rate_corrected_o = {3{ram_wr_en}} & class_corrected_reg;

  // Stage valids and the heartbeat, triplicated. A lost beat must not meet a short WD_TIMEOUT.
  wire [2:0] valid_q;
  wire valid_mismatch;
  wire log_push_next = class_valid_reg && !hm_rst && (staged_new != class_staged_reg);

  assign add_valid_reg   = valid_q[0];
  assign class_valid_reg = valid_q[1];

  wire heartbeat_next = !hm_rst && (sweep_phase[4:0] == 5'd0) && sweep_in_step;

  tk_tmr_reg #(
      .WIDTH(3)
  ) u_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({heartbeat_next, add_valid_reg && !hm_rst, visit_reg && !hm_rst}),
      .q_o       (valid_q),
      .mismatch_o(valid_mismatch)
  );

  // Active auto-mask, loaded only by the commit engine
  wire [N_RO-1:0] automask;
  wire automask_mismatch;

  tk_tmr_reg #(
      .WIDTH(N_RO)
  ) u_automask (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (mask_apply_i),
      .d_i       (staged_reg),
      .q_o       (automask),
      .mismatch_o(automask_mismatch)
  );

  // Request a mask update at a sweep end while staged and active differ. The request is
  // triplicated because an upset would start a commit sequence.
  wire mask_request;
  wire mask_differs = |(staged_reg ^ automask);
  reg  mask_request_next;
  wire request_mismatch;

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
      .mismatch_o(request_mismatch)
  );

  assign mask_request_o = mask_request;

  // Effective mask with the ground override
  generate
    for (ro = 0; ro < N_RO; ro = ro + 1) begin : g_mask
      wire [OVR_W-1:0] override = cfg_override_i[OVR_W*ro+:OVR_W];
      assign ro_mask_o[ro] = (override == `TK_OVR_FORCE_OFF) ||
          ((override == `TK_OVR_AUTO) && automask[ro]);
    end
  endgenerate

  assign hot_o = hot;
  assign dead_o = dead;
  assign stuck_o = stuck;
  assign automask_o = automask;

  // Log every change of a staged bit
  wire [LOG_W-1:0] log_head;
  wire log_mismatch;

  tk_health_log #(
      .WIDTH(LOG_W)
  ) u_masklog (
      .clk       (clk),
      .rst_n     (rst_n),
      .push_i    (log_push_next),
      .load_i    (class_valid_reg),
      .entry_i   ({class_time_reg, stuck_new, dead_new, hot_new, staged_new, class_idx_reg}),
      .pop_i     (masklog_pop_i),
      .valid_o   (masklog_valid_o),
      .head_o    (log_head),
      .level_o   (masklog_level_o),
      .overflow_o(masklog_overflow_o),
      .uncorr_o  (masklog_uncorr_o),
      .scrubbed_o(masklog_scrubbed_o),
      .mismatch_o(log_mismatch)
  );

  assign masklog_readout_o = log_head[0+:IDX_W];
  assign masklog_new_mask_o = log_head[IDX_W];
  assign masklog_cause_o = log_head[IDX_W+1+:3];
  assign masklog_time_o = log_head[IDX_W+4+:TAG_W];

  // Beat every 32 cycles while the sweep is in step
  assign heartbeat_o = valid_q[2];

  // Flag a disagreement of any triplet a cycle later. The flag is a triplet itself, so one
  // upset of it cannot step UPSET_COUNT, and its own disagreement joins the next flag.
  wire mismatch_q;
  wire mismatch_self;
  wire mismatch_next = sweep_mismatch || control_mismatch || sums_mismatch || front_mismatch || read_mismatch ||
      |ro_mismatch || staged_mismatch || add_mismatch || class_mismatch || valid_mismatch ||
      automask_mismatch || request_mismatch || log_mismatch || rate_mismatch || mismatch_self;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mismatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mismatch_next),
      .q_o       (mismatch_q),
      .mismatch_o(mismatch_self)
  );

  assign tmr_mismatch_o = mismatch_q;

endmodule
