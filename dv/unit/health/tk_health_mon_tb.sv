// Health monitor unit test

`timescale 1ns / 1ps

module tk_health_mon_tb;

  localparam int N_TILES = 96;
  localparam int N_RO = 2 * N_TILES;
  localparam int SWEEP = 256;
  localparam int WINDOW = 16;
  localparam int WINDOW_CYCLES = WINDOW * SWEEP;
  localparam int HOT_ON = 40;
  localparam int HOT_OFF = 20;
  localparam int DEAD_ON = 3;
  localparam int DEAD_OFF = 6;
  localparam int STUCK = 10 * SWEEP;
  localparam int RATE_MAX = 32'h00FF_FFFF;
  localparam int LOG_DEPTH = 32;
  localparam longint MAX_CYCLES = 400000;

  // Readouts with a directed role
  localparam int RO_EXACT = 5;
  localparam int RO_BELOW = 6;
  localparam int RO_HYST = 7;
  localparam int RO_DEAD = 8;
  localparam int RO_STUCK = 9;
  localparam int RO_FORCE_ON = 10;
  localparam int RO_FORCE_OFF = 11;
  localparam int RO_TIMED = 12;
  localparam int N_DIRECTED = 13;
  localparam int LAST_LEVEL = 12;

  // DUT ports
  logic clk;
  logic rst_n = 1'b0;
  logic local_rst = 1'b0;
  logic cond_settle = 1'b0;
  logic [N_RO-1:0] ro_pulse = '0;
  logic [N_RO-1:0] ro_level = '0;
  logic [15:0] timebase = '0;
  logic [47:0] time_tag = '0;
  logic [15:0] cfg_window = 16'(WINDOW);
  logic [23:0] cfg_hot_on = 24'(HOT_ON);
  logic [23:0] cfg_hot_off = 24'(HOT_OFF);
  logic [23:0] cfg_dead_on = 24'(DEAD_ON);
  logic [23:0] cfg_dead_off = 24'(DEAD_OFF);
  logic [23:0] cfg_stuck = 24'(STUCK);
  logic cfg_automask_en = 1'b1;
  logic [2*N_RO-1:0] cfg_override = '0;
  logic mask_apply = 1'b0;
  wire mask_request;
  wire [N_RO-1:0] ro_mask;
  wire [N_RO-1:0] hot;
  wire [N_RO-1:0] dead;
  wire [N_RO-1:0] stuck;
  wire [N_RO-1:0] automask;
  logic rate_rd_req = 1'b0;
  logic [7:0] rate_rd_addr = '0;
  wire rate_rd_ack;
  wire [23:0] rate_rd_data;
  logic masklog_pop = 1'b0;
  wire masklog_valid;
  wire [7:0] masklog_readout;
  wire masklog_new_mask;
  wire [2:0] masklog_cause;
  wire [47:0] masklog_time;
  wire [5:0] masklog_level;
  wire [15:0] masklog_overflow;
  wire masklog_uncorr;
  wire masklog_scrubbed;
  wire [2:0] rate_corrected;
  wire heartbeat;
  wire tmr_mismatch;

  tk_health_mon #(
      .N_TILES(N_TILES)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .local_rst_i       (local_rst),
      .cond_settle_i     (cond_settle),
      .ro_pulse_i        (ro_pulse),
      .ro_level_i        (ro_level),
      .timebase_i        (timebase),
      .time_tag_i        (time_tag),
      .cfg_window_i      (cfg_window),
      .cfg_hot_on_i      (cfg_hot_on),
      .cfg_hot_off_i     (cfg_hot_off),
      .cfg_dead_on_i     (cfg_dead_on),
      .cfg_dead_off_i    (cfg_dead_off),
      .cfg_stuck_i       (cfg_stuck),
      .cfg_automask_en_i (cfg_automask_en),
      .cfg_override_i    (cfg_override),
      .mask_apply_i      (mask_apply),
      .mask_request_o    (mask_request),
      .ro_mask_o         (ro_mask),
      .hot_o             (hot),
      .dead_o            (dead),
      .stuck_o           (stuck),
      .automask_o        (automask),
      .rate_rd_req_i     (rate_rd_req),
      .rate_rd_addr_i    (rate_rd_addr),
      .rate_rd_ack_o     (rate_rd_ack),
      .rate_rd_data_o    (rate_rd_data),
      .masklog_pop_i     (masklog_pop),
      .masklog_valid_o   (masklog_valid),
      .masklog_readout_o (masklog_readout),
      .masklog_new_mask_o(masklog_new_mask),
      .masklog_cause_o   (masklog_cause),
      .masklog_time_o    (masklog_time),
      .masklog_level_o   (masklog_level),
      .masklog_overflow_o(masklog_overflow),
      .masklog_uncorr_o  (masklog_uncorr),
      .masklog_scrubbed_o(masklog_scrubbed),
      .rate_corrected_o  (rate_corrected),
      .heartbeat_o       (heartbeat),
      .tmr_mismatch_o    (tmr_mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model of the sweep rules
  typedef struct {
    longint at;
    int ro;
    bit hot;
    bit dead;
    bit stuck;
    bit staged;
    int last;
    bit log;
    longint tag;
  } effect_t;

  typedef struct {
    int ro;
    bit staged;
    bit [2:0] cause;
    longint tag;
    bit bad;
  } log_t;

  int m_pre[N_RO];
  bit m_all_high[N_RO];
  bit m_last_level[N_RO];
  int m_cur[N_RO];
  int m_last[N_RO];
  int m_high[N_RO];
  int m_seen[N_RO];
  bit m_incomplete[N_RO];
  bit m_count_bad[N_RO];
  bit m_last_bad[N_RO];
  bit m_high_bad[N_RO];
  bit m_window_last;
  bit m_warm;
  bit v_hot[N_RO];
  bit v_dead[N_RO];
  bit v_stuck[N_RO];
  bit v_staged[N_RO];
  int v_last[N_RO];
  bit m_active[N_RO];
  int m_sweep;
  bit m_request;
  int m_log_overflow;
  effect_t effects[$];
  log_t m_log[$];
  bit log_push_now;
  log_t log_push_entry;

  longint cycle;
  longint start_cycle;
  longint total_cycles;
  int errors;
  string first_error;

  // Stimulus state
  int target[N_RO];
  int rate_ppm[N_RO];
  bit level_stuck[N_RO];
  int level_low_left[N_RO];
  int low_ppm = 0;
  int cond_age = -1;
  int pop_permille;
  bit apply_enable;
  int apply_delay;
  int read_hist[$];
  bit read_busy;
  bit read_done;
  bit read_enable = 1;
  int beat_gap;
  int beats_seen = 0;
  bit checks_off = 0;
  int read_wait;
  int reads_checked;
  longint read_start_at = -1;
  int read_start_addr;
  longint read_ack_cycle;
  int read_ack_data;
  int read_ack_wait;
  int log_entries_checked;
  int upsets_done;
  int mismatch_cycles;
  bit mismatch_due[longint];
  bit mismatch_checks = 0;

  function automatic int ovr(int r);
    return int'(cfg_override[2*r+:2]);
  endfunction

  function automatic bit eff_mask(int r);
    return (ovr(r) == 2) || (ovr(r) == 0 && m_active[r]);
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Clear what a reset clears
  task automatic model_reset(bit global_reset);
    for (int r = 0; r < N_RO; r++) begin
      m_pre[r] = 0;
      m_all_high[r] = 1;
      m_last_level[r] = 1;
      m_seen[r] = 0;
      if (global_reset) begin
        m_cur[r] = 0;
        m_last[r] = 0;
        m_high[r] = 0;
        m_incomplete[r] = 0;
        m_count_bad[r] = 0;
        m_last_bad[r] = 0;
        m_high_bad[r] = 0;
        v_hot[r] = 0;
        v_dead[r] = 0;
        v_stuck[r] = 0;
        v_last[r] = 0;
        v_staged[r] = 0;
        m_active[r] = 0;
      end
    end
    m_sweep = 0;
    m_window_last = global_reset ? 0 : (1 >= int'(cfg_window));
    m_request = 0;
    visits.delete();
    if (global_reset) begin
      m_warm = 0;
      m_log_overflow = 0;
      effects.delete();
      m_log.delete();
      log_push_now = 0;
    end
  endtask

  // Visit readout r in cycle n: fold the counts now, classify two cycles later with the
  // thresholds of that cycle, and make the result visible from n + 3
  typedef struct {
    longint at;
    int ro;
    int cnt;
    bit incomplete;
    int prev_last;
    int high;
    bit last_visit;
    bit enable;
    int override;
    longint tag;
  } visit_t;

  visit_t visits[$];

  // The first visit after a reset restarts the count; after the global reset it also ignores
  // the last count and the high time, after a local reset it keeps them and marks the window
  // incomplete. Uncorrectable words are handled as the specification says.
  task automatic model_visit(int r, longint n);
    visit_t x;
    bit fresh;
    bit cold;
    bit count_bad;
    int base;
    int high_old;
    fresh = (n - start_cycle) < 257;
    cold = fresh && !m_warm;
    count_bad = m_count_bad[r] && !cold;
    base = (fresh || count_bad) ? 0 : m_cur[r];
    x.cnt = base + m_pre[r];
    if (x.cnt > RATE_MAX) x.cnt = RATE_MAX;
    x.incomplete = cold ? 0 : (fresh || count_bad || m_incomplete[r]);
    x.prev_last = (cold || (m_last_bad[r] && !cold)) ? 0 : m_last[r];
    if (cold) high_old = 0;
    else if (m_high_bad[r]) high_old = v_stuck[r] ? 65535 : 0;
    else high_old = m_high[r];
    if (!m_all_high[r] || cold) x.high = 0;
    else if (fresh) x.high = high_old;
    else x.high = (high_old == 65535) ? 65535 : high_old + 1;
    m_count_bad[r] = 0;
    m_last_bad[r] = 0;
    m_high_bad[r] = 0;
    x.last_visit = m_window_last;
    m_seen[r] = x.last_visit ? 0 : x.cnt;
    x.enable = cfg_automask_en;
    x.override = ovr(r);
    x.ro = r;
    x.at = n + 2;
    x.tag = longint'(time_tag);
    visits.push_back(x);
  endtask

  // Classify two cycles after the visit and write the words back
  task automatic model_classify(longint n);
    while (visits.size() > 0 && visits[0].at <= n) begin
      visit_t x;
      effect_t e;
      bit h;
      bit d;
      bit decides;
      x = visits.pop_front();
      decides = x.last_visit && !x.incomplete;
      h = v_hot[x.ro] || (x.cnt >= int'(cfg_hot_on));
      if (decides && x.cnt < int'(cfg_hot_off)) h = 0;
      d = v_dead[x.ro];
      if (decides) begin
        if (x.cnt < int'(cfg_dead_on)) d = 1;
        else if (x.cnt >= int'(cfg_dead_off)) d = 0;
      end
      if (x.last_visit) begin
        m_last[x.ro] = x.cnt;
        m_cur[x.ro] = 0;
        m_incomplete[x.ro] = 0;
      end else begin
        m_last[x.ro] = x.prev_last;
        m_cur[x.ro] = x.cnt;
        m_incomplete[x.ro] = x.incomplete;
      end
      m_high[x.ro] = x.high;
      e.at = n + 1;
      e.ro = x.ro;
      e.hot = h;
      e.dead = d;
      e.stuck = (x.high * 256) >= int'(cfg_stuck);
      e.staged = x.enable && x.override == 0 && (h || d || e.stuck);
      e.last = m_last[x.ro];
      e.log = e.staged != v_staged[x.ro];
      e.tag = x.tag;
      effects.push_back(e);
    end
  endtask

  // Advance the model over cycle n with the inputs of that cycle
  task automatic model_step(longint n);
    int phase;
    bit differs;
    bit pop;
    phase = int'(n % longint'(SWEEP));
    if (!rst_n) begin
      model_reset(1);
      start_cycle = 0;
      return;
    end
    differs = 0;
    for (int r = 0; r < N_RO; r++) if (v_staged[r] != m_active[r]) differs = 1;
    if (n - start_cycle >= 259) m_warm = 1;
    if (local_rst) begin
      model_reset(0);
      start_cycle = n + 1;
    end else begin
      if (phase < N_RO && n >= start_cycle + 1) model_visit(phase, n);
      model_classify(n);
      // A cycle is low only after a low cycle before it, and reset cycles of the monitor and
      // the reset and settle cycles of the conditioner count as high
      for (int r = 0; r < N_RO; r++) begin
        bit level_high;
        level_high = ro_level[r] || cond_settle || m_last_level[r];
        m_last_level[r] = ro_level[r] || cond_settle;
        if (phase == r && n >= start_cycle + 1) begin
          m_pre[r] = int'(ro_pulse[r]);
          m_all_high[r] = level_high;
        end else begin
          if (ro_pulse[r] && m_pre[r] < 255) m_pre[r]++;
          m_all_high[r] = m_all_high[r] && level_high;
        end
      end
      if (phase == SWEEP - 1) begin
        m_request = differs && !mask_apply;
        m_sweep = m_window_last ? 0 : m_sweep + 1;
        m_window_last = (m_sweep + 1) >= int'(cfg_window);
      end else if (mask_apply) begin
        m_request = 0;
      end
    end
    pop = masklog_pop && m_log.size() > 0;
    if (pop) void'(m_log.pop_front());
    if (log_push_now) begin
      if (m_log.size() < LOG_DEPTH) m_log.push_back(log_push_entry);
      else if (m_log_overflow < 65535) m_log_overflow++;
    end
    if (mask_apply) for (int r = 0; r < N_RO; r++) m_active[r] = v_staged[r];
  endtask

  // Make the effects of visits three cycles back visible
  task automatic model_apply(longint n);
    log_push_now = 0;
    while (effects.size() > 0 && effects[0].at <= n) begin
      effect_t e;
      e = effects.pop_front();
      v_hot[e.ro] = e.hot;
      v_dead[e.ro] = e.dead;
      v_stuck[e.ro] = e.stuck;
      v_staged[e.ro] = e.staged;
      v_last[e.ro] = e.last;
      if (e.log) begin
        log_push_now = 1;
        log_push_entry.ro = e.ro;
        log_push_entry.staged = e.staged;
        log_push_entry.cause = {e.stuck, e.dead, e.hot};
        log_push_entry.tag = e.tag;
        log_push_entry.bad = 0;
      end
    end
  endtask

  // Compare every output with the model
  task automatic check_outputs();
    if (!rst_n) return;
    for (int r = 0; r < N_RO; r++) begin
      if (hot[r] !== v_hot[r]) fail($sformatf("hot[%0d] %b, model %b", r, hot[r], v_hot[r]));
      if (dead[r] !== v_dead[r]) fail($sformatf("dead[%0d] %b, model %b", r, dead[r], v_dead[r]));
      if (stuck[r] !== v_stuck[r])
        fail($sformatf("stuck[%0d] %b, model %b", r, stuck[r], v_stuck[r]));
      if (automask[r] !== m_active[r])
        fail($sformatf("automask[%0d] %b, model %b", r, automask[r], m_active[r]));
      if (ro_mask[r] !== eff_mask(r))
        fail($sformatf("ro_mask[%0d] %b, model %b", r, ro_mask[r], eff_mask(r)));
      if (u_dut.staged_reg[r] !== v_staged[r])
        fail($sformatf("staged[%0d] %b, model %b", r, u_dut.staged_reg[r], v_staged[r]));
    end
    if (mask_request !== m_request)
      fail($sformatf("mask_request %b, model %b", mask_request, m_request));
    if (u_dut.window_last !== m_window_last)
      fail($sformatf("window end flag %b, model %b", u_dut.window_last, m_window_last));
    if (masklog_valid !== (m_log.size() > 0))
      fail($sformatf("masklog_valid %b, model holds %0d", masklog_valid, m_log.size()));
    if (int'(masklog_level) != m_log.size())
      fail($sformatf("masklog_level %0d, model %0d", masklog_level, m_log.size()));
    if (int'(masklog_overflow) != m_log_overflow)
      fail($sformatf("masklog_overflow %0d, model %0d", masklog_overflow, m_log_overflow));
    if (m_log.size() > 0 && masklog_uncorr !== m_log[0].bad)
      fail($sformatf("masklog_uncorr %b, model %b", masklog_uncorr, m_log[0].bad));
    if (m_log.size() > 0 && !m_log[0].bad) begin
      if (int'(masklog_readout) != m_log[0].ro || masklog_new_mask !== m_log[0].staged ||
          masklog_cause !== m_log[0].cause || masklog_time !== 48'(m_log[0].tag))
        fail($sformatf(
             "log head ro %0d new %b cause %b time %0d, model ro %0d new %b cause %b time %0d",
             masklog_readout,
             masklog_new_mask,
             masklog_cause,
             masklog_time,
             m_log[0].ro,
             m_log[0].staged,
             m_log[0].cause,
             m_log[0].tag
             ));
      if (masklog_pop) log_entries_checked++;
    end
  endtask

  // Conditioner local reset: 16 reset and 128 settle cycles, and the synchronizers cleared from
  // the second reset cycle until two cycles after the reset, with no pulse meanwhile
  localparam int COND_RESET = 16;
  localparam int COND_SETTLE = 128;

  function automatic bit cond_low();
    return cond_age >= 1 && cond_age <= COND_RESET + 1;
  endfunction

  // Pulse stimulus: targets per window for directed readouts, rates for the rest
  task automatic drive_readouts();
    for (int r = 0; r < N_RO; r++) begin
      bit p;
      p = 0;
      if (target[r] >= 0) begin
        p = (m_seen[r] + m_pre[r] < target[r]) && !ro_pulse[r];
      end else if (rate_ppm[r] > 0) begin
        p = ($urandom % 1000000) < rate_ppm[r];
      end
      ro_pulse[r] = p;
      if (level_stuck[r] && level_low_left[r] == 0 && low_ppm > 0 && ($urandom % 1000000) < low_ppm)
        level_low_left[r] = (($urandom % 8) == 0) ? 2 : 1;
      if (level_low_left[r] > 0) begin
        ro_level[r] = 1'b0;
        level_low_left[r]--;
      end else begin
        ro_level[r] = level_stuck[r] ? 1'b1 : p;
      end
      if (cond_low()) begin
        ro_pulse[r] = 1'b0;
        ro_level[r] = 1'b0;
      end
    end
    cond_settle = cond_age >= 0;
    if (cond_age >= 0) cond_age = (cond_age + 1 < COND_RESET + COND_SETTLE) ? cond_age + 1 : -1;
  endtask

  // Commit engine stand-in: apply a requested mask after a random delay
  task automatic drive_commit();
    mask_apply = 1'b0;
    if (!apply_enable) return;
    if (apply_delay > 0) begin
      apply_delay--;
      if (apply_delay == 0) mask_apply = 1'b1;
    end else if (mask_request && !mask_apply) begin
      // Land some applies on a sweep end, where the request is also evaluated
      if (($urandom % 3) == 0)
        apply_delay = 255 - int'(cycle % longint'(SWEEP)) + SWEEP * ($urandom % 2);
      else apply_delay = 20 + ($urandom % 300);
      if (apply_delay == 0) apply_delay = SWEEP;
    end else if (($urandom % 20000) == 0) begin
      mask_apply = 1'b1;
    end
  endtask

  // Register reads of HM_STATUS at random times and addresses, or at a set cycle
  task automatic drive_read();
    if (read_busy && read_done) begin
      read_busy   = 0;
      read_done   = 0;
      rate_rd_req = 1'b0;
    end
    if (!read_busy && cycle == read_start_at) begin
      read_busy = 1;
      read_wait = 0;
      rate_rd_req = 1'b1;
      rate_rd_addr = 8'(read_start_addr);
      read_hist.delete();
    end
    if (read_enable && !read_busy && rst_n && !local_rst && ($urandom % 50) == 0) begin
      read_busy = 1;
      read_wait = 0;
      rate_rd_req = 1'b1;
      rate_rd_addr = 8'($urandom % 200);
      read_hist.delete();
    end
  endtask

  // Check a read at its acknowledge against the count of that cycle. The configuration slave
  // raises PREADY in the next cycle, so the acknowledge cycle is the access cycle.
  task automatic check_read();
    int expect_value;
    if (!rst_n) return;
    if (rate_rd_ack && !rate_rd_req) fail("rate_rd_ack without a request");
    if (!rate_rd_req) return;
    read_hist.push_back((int'(rate_rd_addr) < N_RO) ? v_last[rate_rd_addr] : 0);
    read_wait++;
    if (read_wait > 600) fail("HM_STATUS read not acknowledged within 600 cycles");
    if (rate_rd_ack) begin
      if (read_hist.size() < 4) begin
        fail("rate_rd_ack less than three cycles after the request");
      end else begin
        expect_value = read_hist[read_hist.size()-1];
        if (int'(rate_rd_data) != expect_value)
          fail($sformatf(
               "HM_STATUS[%0d] count %0d, model %0d", rate_rd_addr, rate_rd_data, expect_value));
        reads_checked++;
      end
      read_ack_cycle = cycle;
      read_ack_data = int'(rate_rd_data);
      read_ack_wait = read_hist.size() - 1;
      read_done = 1;
    end
  endtask

  // One clock cycle: step the model over the cycle that ended, then drive and check
  task automatic step();
    // Count the corrected words at the end of the cycle, as the counter samples them, after
    // every input of the cycle (a local reset among them) has been driven
    #1;
    if (rst_n && rate_corrected != 3'b000) begin
      rate_pulses += $countones(rate_corrected);
      rate_pulse_cycle = cycle;
      rate_pulse_bits = rate_corrected;
    end
    @(posedge clk);
    model_step(cycle);
    if (rst_n) cycle++;
    model_apply(cycle);
    total_cycles++;
    if (total_cycles > MAX_CYCLES) begin
      $display("FAIL %s: cycle watchdog expired", test_name);
      $finish;
    end
    @(negedge clk);
    timebase = rst_n ? 16'(cycle) : 16'd0;
    time_tag = 48'h1234_0000_0000 + 48'(cycle * 3);
    drive_readouts();
    drive_commit();
    masklog_pop = ($urandom % 1000) < pop_permille;
    drive_read();
    #1;
    if (heartbeat) beats_seen++;
    if (rst_n && masklog_scrubbed) masklog_scrubs++;
    if (!checks_off) begin
      check_outputs();
      check_read();
      check_heartbeat();
      check_mismatch();
    end
  endtask

  // The mismatch output is high exactly in the cycle after each triplet flip
  task automatic check_mismatch();
    bit due;
    if (!rst_n || !mismatch_checks) return;
    due = mismatch_due.exists(cycle);
    if (due) mismatch_due.delete(cycle);
    if (tmr_mismatch) mismatch_cycles++;
    if (tmr_mismatch !== due)
      fail($sformatf("tmr_mismatch %b, expected %b", tmr_mismatch, due));
  endtask

  // The sweep beats at least every 64 cycles outside reset
  task automatic check_heartbeat();
    if (!rst_n || local_rst) begin
      beat_gap = -2;
      return;
    end
    if (heartbeat) beat_gap = 0;
    else beat_gap++;
    if (beat_gap > 64) fail("no heartbeat for 64 cycles");
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  // Directed expectations, judged on the model and the DUT together
  task automatic expect_flag(string what, bit dut_value, bit model_value, bit want);
    if (dut_value !== want || model_value !== want)
      fail($sformatf("%s: expected %b, DUT %b, model %b", what, want, dut_value, model_value));
    else $display("  ok: %s = %b", what, want);
  endtask

  // Flip one bit of one copy of a triplet of the monitor
`define TK_FLIP(T) \
  begin \
    int b; \
    b = $urandom % $bits(T.copy0_reg); \
    case (c) \
      0: T.copy0_reg[b] = ~T.copy0_reg[b]; \
      1: T.copy1_reg[b] = ~T.copy1_reg[b]; \
      default: T.copy2_reg[b] = ~T.copy2_reg[b]; \
    endcase \
  end

  task automatic upset_triplet();
    int c;
    int which;
    bit mismatch_before;
    c = $urandom % 3;
    which = $urandom % 21;
    mismatch_before = tmr_mismatch;
    case (which)
      0: `TK_FLIP(u_dut.u_sweep)
      1: `TK_FLIP(u_dut.u_control)
      2: `TK_FLIP(u_dut.u_front)
      3: `TK_FLIP(u_dut.u_read)
      4: `TK_FLIP(u_dut.u_staged)
      5: `TK_FLIP(u_dut.u_add)
      6: `TK_FLIP(u_dut.u_class)
      7: `TK_FLIP(u_dut.u_valid)
      8: `TK_FLIP(u_dut.u_mask_request)
      9: `TK_FLIP(u_dut.u_masklog.u_entry)
      10: `TK_FLIP(u_dut.u_masklog.u_overflow)
      11: `TK_FLIP(u_dut.u_masklog.u_log.u_state)
      12: `TK_FLIP(u_dut.g_ro[RO_STUCK].u_ro.u_state)
      13: `TK_FLIP(u_dut.g_ro[RO_DEAD].u_ro.u_state)
      14: `TK_FLIP(u_dut.g_ro[100].u_ro.u_state)
      15: `TK_FLIP(u_dut.u_mismatch)
      16: `TK_FLIP(u_dut.u_sums)
      17: `TK_FLIP(u_dut.u_masklog.u_overflow_inc)
      19: `TK_FLIP(u_dut.u_rate.u_rate_ram.g_macro.u_write)
      20: `TK_FLIP(u_dut.u_rate.u_rate_ram.g_macro.u_bypass)
      default: `TK_FLIP(u_dut.u_automask)
    endcase
    #1;
    if (tmr_mismatch !== mismatch_before) fail("one flipped copy changed tmr_mismatch at once");
    mismatch_due[cycle+1] = 1'b1;
    upsets_done++;
  endtask

  // Flip the last level of readout r in one copy of its state triplet
  task automatic upset_last_level(int r);
    int c;
    bit mismatch_before;
    c = $urandom % 3;
    mismatch_before = tmr_mismatch;
    case (r)
      RO_STUCK:
      case (c)
        0: u_dut.g_ro[RO_STUCK].u_ro.u_state.copy0_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_STUCK].u_ro.u_state.copy0_reg[LAST_LEVEL];
        1: u_dut.g_ro[RO_STUCK].u_ro.u_state.copy1_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_STUCK].u_ro.u_state.copy1_reg[LAST_LEVEL];
        default:
        u_dut.g_ro[RO_STUCK].u_ro.u_state.copy2_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_STUCK].u_ro.u_state.copy2_reg[LAST_LEVEL];
      endcase
      default:
      case (c)
        0: u_dut.g_ro[RO_TIMED].u_ro.u_state.copy0_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_TIMED].u_ro.u_state.copy0_reg[LAST_LEVEL];
        1: u_dut.g_ro[RO_TIMED].u_ro.u_state.copy1_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_TIMED].u_ro.u_state.copy1_reg[LAST_LEVEL];
        default:
        u_dut.g_ro[RO_TIMED].u_ro.u_state.copy2_reg[LAST_LEVEL] = ~u_dut.g_ro[RO_TIMED].u_ro.u_state.copy2_reg[LAST_LEVEL];
      endcase
    endcase
    #1;
    if (tmr_mismatch !== mismatch_before) fail("one flipped copy changed tmr_mismatch at once");
    mismatch_due[cycle+1] = 1'b1;
    upsets_done++;
  endtask

  // Drive a low of the given length on readout r from cycle v + offset, with v a visit of r,
  // and return v
  task automatic drive_low(int r, int offset, int length, output longint visit);
    while (((cycle + 1 - offset) % SWEEP + SWEEP) % SWEEP != r) step();
    level_low_left[r] = length;
    visit = cycle + 1 - offset;
    step();
  endtask

  // Run until the given cycle, noting whether readout r was ever not stuck
  task automatic run_until(longint end_cycle, int r, inout bit lost);
    while (cycle < end_cycle) begin
      step();
      if (!stuck[r]) lost = 1;
    end
  endtask

  // Flip one bit of one copy of the rate memory's write triplet ({enable, address}) or of its
  // bypass triplet. The vote must hide it, so the model takes no effect.
  localparam int WRITE_ENABLE_BIT = 8;

`define TK_RATE_RAM u_dut.u_rate.u_rate_ram.g_macro

  task automatic upset_rate_copy(bit bypass, int b);
    int c;
    c = $urandom % 3;
    if (bypass) `TK_FLIP(`TK_RATE_RAM.u_bypass)
    else begin
      case (c)
        0: `TK_RATE_RAM.u_write.copy0_reg[b] = ~`TK_RATE_RAM.u_write.copy0_reg[b];
        1: `TK_RATE_RAM.u_write.copy1_reg[b] = ~`TK_RATE_RAM.u_write.copy1_reg[b];
        default: `TK_RATE_RAM.u_write.copy2_reg[b] = ~`TK_RATE_RAM.u_write.copy2_reg[b];
      endcase
    end
    mismatch_due[cycle+1] = 1'b1;
    upsets_done++;
  endtask

  // Flip a copy of the bypass flag after the memory read of readout r, so that a plain flag
  // would hand the visit of r the record in the bypass register, which belongs to another readout
  task automatic upset_bypass(int r);
    int other;
    other = int'(`TK_RATE_RAM.wr_addr_reg);
    step();
    if (`TK_RATE_RAM.bypass_reg)
      fail($sformatf("the sweep read of readout %0d took the bypass", r));
    upset_rate_copy(1, 0);
    $display("  bypass copy set at the read of readout %0d, beside the record of readout %0d", r,
             other);
  endtask

  // Wait for the write-back of readout r and flip a copy of its write enable, or of one
  // address bit, which as a plain flop would lose the write or move it to another readout
  task automatic upset_write(int r, bit address);
    while ((cycle % longint'(SWEEP)) != longint'(r + 3)) step();
    if (!`TK_RATE_RAM.wr_pending_reg || int'(`TK_RATE_RAM.wr_addr_reg) != r)
      fail($sformatf("no write-back of readout %0d to upset", r));
    upset_rate_copy(0, address ? ($urandom % WRITE_ENABLE_BIT) : WRITE_ENABLE_BIT);
  endtask

  // Flip bits of the stored rate word of readout r in slice s, away from its visit
  task automatic upset_rate(int r, int s, int flips);
    int width;
    int b0;
    int b1;
    width = (s == 0) ? 32 : 31;
    while ((cycle % longint'(SWEEP)) != longint'((r + 128) % SWEEP)) step();
    b0 = $urandom % width;
    b1 = (b0 + 1 + ($urandom % (width - 1))) % width;
    for (int k = 0; k < flips; k++) begin
      int b;
      b = (k == 0) ? b0 : b1;
      case (s)
        0: u_dut.u_rate.u_rate_ram.g_macro.g_slice[0].u_macro.mem[r][b] =
              ~u_dut.u_rate.u_rate_ram.g_macro.g_slice[0].u_macro.mem[r][b];
        1: u_dut.u_rate.u_rate_ram.g_macro.g_slice[1].u_macro.mem[r][b] =
              ~u_dut.u_rate.u_rate_ram.g_macro.g_slice[1].u_macro.mem[r][b];
        default: u_dut.u_rate.u_rate_ram.g_macro.g_slice[2].u_macro.mem[r][b] =
              ~u_dut.u_rate.u_rate_ram.g_macro.g_slice[2].u_macro.mem[r][b];
      endcase
    end
    if (flips > 1) begin
      if (s == 0) m_count_bad[r] = 1;
      else if (s == 1) m_last_bad[r] = 1;
      else m_high_bad[r] = 1;
    end
    upsets_done++;
  endtask

  // Corrected words and entries seen, and the single flips that each must meet once
  int rate_pulses = 0;
  int rate_singles = 0;
  longint rate_pulse_cycle = -1;
  bit [2:0] rate_pulse_bits = 3'b000;
  int masklog_scrubs = 0;

  // Flip one given bit of the stored code of mask-log entry k from the head
  task automatic upset_log_bit(int k, int position);
    int index;
    index = (int'(u_dut.u_masklog.u_log.rd_ptr) + k) % LOG_DEPTH;
    u_dut.u_masklog.u_log.mem[index][position] = ~u_dut.u_masklog.u_log.mem[index][position];
  endtask

  // Flip bits of the stored code of mask-log entry k from the head
  task automatic upset_log(int k, int flips);
    int index;
    int width;
    int b0;
    int b1;
    width = $bits(u_dut.u_masklog.u_log.mem[0]);
    index = (int'(u_dut.u_masklog.u_log.rd_ptr) + k) % LOG_DEPTH;
    b0 = $urandom % width;
    b1 = (b0 + 1 + ($urandom % (width - 1))) % width;
    u_dut.u_masklog.u_log.mem[index][b0] = ~u_dut.u_masklog.u_log.mem[index][b0];
    if (flips > 1) begin
      u_dut.u_masklog.u_log.mem[index][b1] = ~u_dut.u_masklog.u_log.mem[index][b1];
      m_log[k].bad = 1;
    end
  endtask

  // Return the first visit of readout r in cycle n or later
  function automatic longint next_visit(int r, longint n);
    return n + ((longint'(r) - n) % longint'(SWEEP) + longint'(SWEEP)) % longint'(SWEEP);
  endfunction

  // Check that the single flip of word s of readout r counted once, in the write-back
  // cycle of its visit at v
  task automatic expect_one_correction(string what, int pulses_before, int s, longint v);
    if (rate_pulses - pulses_before != 1 || rate_pulse_bits != 3'(1 << s) ||
        rate_pulse_cycle != v + 2)
      fail($sformatf("%s: %0d corrections, last bits %b at cycle %0d, expected one at cycle %0d",
                     what, rate_pulses - pulses_before, rate_pulse_bits, rate_pulse_cycle, v + 2));
    else $display("  ok: %s, one correction at cycle %0d", what, rate_pulse_cycle);
  endtask

  // Flip one bit of word s of readout r and start a local reset at the visit that reads it or
  // one or two cycles after. That visit has no effect, so the first visit after the reset is
  // the one that writes the word back, and the flip counts once there.
  task automatic lost_visit_ecc(int r, int offset, int s);
    int pulses_before;
    longint visit;
    longint first_visit;
    read_enable = 0;
    while (read_busy) step();
    pulses_before = rate_pulses;
    upset_rate(r, s, 1);
    rate_singles++;
    while ((cycle % longint'(SWEEP)) != longint'(r)) step();
    visit = cycle;
    repeat (offset) step();
    apply_enable = 0;
    local_rst = 1'b1;
    run(16);
    local_rst = 1'b0;
    first_visit = next_visit(r, start_cycle + 1);
    apply_enable = 1;
    run(2 * SWEEP);
    read_enable = 1;
    expect_one_correction($sformatf("readout %0d, word %0d, reset at visit %0d + %0d", r, s, visit,
                                    offset), pulses_before, s, first_visit);
  endtask

  // Flip one bit of the count word of readout r and end a local reset before its visit. The
  // first visit after the reset restarts the count and overwrites the word, and still counts it.
  task automatic fresh_count_ecc(int r);
    int pulses_before;
    longint first_visit;
    read_enable = 0;
    while (read_busy) step();
    pulses_before = rate_pulses;
    upset_rate(r, 0, 1);
    rate_singles++;
    apply_enable = 0;
    local_rst = 1'b1;
    run(16);
    local_rst = 1'b0;
    first_visit = next_visit(r, start_cycle + 1);
    apply_enable = 1;
    run(2 * SWEEP);
    read_enable = 1;
    expect_one_correction($sformatf("readout %0d, count word restarted after a local reset", r),
                          pulses_before, 0, first_visit);
  endtask

  // Flip one bit of word s of readout r before a visit that overwrites the word without using
  // it, and check that the flip counts once. The high time of a readout with a low cycle
  // restarts at 0, and the last count at the end of a window is replaced by the window count.
  task automatic unused_word_ecc(int r, int s);
    int pulses_before;
    longint visit;
    string word;
    word = (s == 1) ? "last count" : "high time";
    read_enable = 0;
    while (read_busy) step();
    if (s == 1) begin
      while (!(u_dut.window_last && (cycle % longint'(SWEEP)) == 0)) step();
    end
    pulses_before = rate_pulses;
    upset_rate(r, s, 1);
    rate_singles++;
    visit = next_visit(r, cycle + 1);
    while (cycle < visit) step();
    if (s == 1 && !m_window_last)
      fail($sformatf("readout %0d: the visit at %0d does not end a window", r, visit));
    if (s == 2 && m_all_high[r])
      fail($sformatf("readout %0d: no low cycle before the visit at %0d", r, visit));
    run(2 * SWEEP);
    read_enable = 1;
    expect_one_correction($sformatf("readout %0d, %s overwritten unused", r, word), pulses_before,
                          s, visit);
  endtask

  // Start a conditioner local reset in cycle v + offset, with v a visit of readout r, and check
  // that the stuck readout stays stuck and masked until two sweeps after the settle time
  task automatic cond_reset_stuck(int r, int offset);
    longint visit;
    bit lost;
    while (((cycle + 1 - offset) % SWEEP + SWEEP) % SWEEP != r) step();
    visit = cycle + 1 - offset;
    cond_age = 0;
    lost = 0;
    for (int k = 0; k < COND_RESET + COND_SETTLE + 2 * SWEEP; k++) begin
      step();
      if (!stuck[r] || !ro_mask[r] || !u_dut.staged_reg[r]) lost = 1;
    end
    if (lost)
      fail($sformatf("readout %0d, conditioner reset at visit %0d + %0d: stuck readout unmasked",
                     r, visit, offset));
    else
      $display("  ok: readout %0d, conditioner reset at visit %0d + %0d, stayed stuck and masked", r,
               visit, offset);
  endtask

  // Readouts whose visits reach the spare memory slots, and the bound of a read's wait from its
  // request, or from cycle s + 259 after a monitor reset, to its acknowledge
  localparam int STATUS_FIRST = N_RO - 4;
  localparam int PENABLE_FIRST = -6;
  localparam int PENABLE_LAST = 4;
  localparam int INIT_WAIT = 259;
  localparam int READ_WAIT_MAX = N_RO + 6;

  int target_low[N_RO];
  int target_high[N_RO];
  int status_reads = 0;
  int longest_wait = 0;

  // Name a cycle relative to a visit or a reset
  function automatic string relative(string base, longint delta);
    if (delta == 0) return base;
    return $sformatf("%s %s %0d", base, (delta < 0) ? "-" : "+", (delta < 0) ? -delta : delta);
  endfunction

  // Step, and give each readout under test its other target after a visit that ends a window,
  // so that every window count differs from the one before
  task automatic status_step();
    step();
    for (int r = STATUS_FIRST; r < N_RO; r++)
      if (m_window_last && (cycle % longint'(SWEEP)) == longint'(r + 1))
        target[r] = (target[r] == target_low[r]) ? target_high[r] : target_low[r];
  endtask

  // Read HM_STATUS[r] with PENABLE in cycle v + offset, with v the next visit of r that ends a
  // window. The slave requests in the cycle after PENABLE and raises PREADY in the cycle after
  // the acknowledge, so the acknowledge cycle is the access cycle. The reference count is that
  // of before the visit up to v + 2 and the new one from v + 3.
  task automatic status_read(int r, int offset);
    longint visit;
    longint access;
    int old_count;
    int new_count;
    int expect_count;
    while (!(m_window_last && (cycle % longint'(SWEEP)) == longint'(r + PENABLE_FIRST - 1)))
      status_step();
    visit = cycle - PENABLE_FIRST + 1;
    read_start_at = visit + offset + 1;
    read_start_addr = r;
    old_count = -1;
    new_count = -1;
    while (cycle < visit + 3 || cycle < read_start_at || read_busy) begin
      status_step();
      if (cycle == visit + 2) old_count = v_last[r];
      if (cycle == visit + 3) new_count = v_last[r];
    end
    access = read_ack_cycle;
    expect_count = (access >= visit + 3) ? new_count : old_count;
    status_reads++;
    if (old_count == new_count)
      fail($sformatf("readout %0d: the window ending at %0d kept the count %0d", r, visit,
                     old_count));
    else if (read_ack_data != expect_count)
      fail($sformatf("readout %0d, PENABLE in %s: PREADY in %s returned %0d, expected the %s count %0d",
                     r, relative("v", offset), relative("v", access + 1 - visit), read_ack_data,
                     (expect_count == new_count) ? "new" : "old", expect_count));
    else
      $display("  ok: readout %0d, PENABLE in %s, PREADY in %s, %s count %0d", r,
               relative("v", offset), relative("v", access + 1 - visit),
               (expect_count == new_count) ? "new" : "old", expect_count);
  endtask

  // Request HM_STATUS[r] in a cycle of the given sweep phase and keep the longest wait
  task automatic timed_read(int r, int phase);
    while (read_busy || ((cycle + 1) % longint'(SWEEP)) != longint'(phase)) status_step();
    read_start_at   = cycle + 1;
    read_start_addr = r;
    status_step();
    while (read_busy) status_step();
    if (read_ack_wait > longest_wait) longest_wait = read_ack_wait;
    if (read_ack_wait > READ_WAIT_MAX)
      fail($sformatf("HM_STATUS[%0d] requested at phase %0d waited %0d cycles, bound %0d", r, phase,
                     read_ack_wait, READ_WAIT_MAX));
  endtask

  // End a local reset of the monitor so that cycle s + 259 falls on the given sweep phase,
  // request HM_STATUS[r] in cycle s, and return the acknowledge cycle relative to s
  task automatic reset_read(int r, int phase, output longint ack_delay);
    while (read_busy || ((cycle + 16 + INIT_WAIT) % longint'(SWEEP)) != longint'(phase))
      status_step();
    apply_enable = 0;
    local_rst = 1'b1;
    repeat (16) status_step();
    local_rst = 1'b0;
    rate_rd_req = 1'b1;
    rate_rd_addr = 8'(r);
    read_busy = 1;
    read_wait = 0;
    read_hist.delete();
    apply_enable = 1;
    while (read_busy) status_step();
    ack_delay = read_ack_cycle - start_cycle;
    if (ack_delay < INIT_WAIT + 3 || ack_delay > INIT_WAIT + READ_WAIT_MAX)
      fail($sformatf("HM_STATUS[%0d] requested at the end of a local reset answered in %s", r,
                     relative("s", ack_delay + 1)));
    else
      $display("  ok: HM_STATUS[%0d] requested in s, s + 259 at phase %0d, PREADY in %s", r, phase,
               relative("s", ack_delay + 1));
  endtask

  int seed;
  string test_name;
  bit masked_seen;
  bit burst_done;
  longint onset_cycle;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tk_health_mon";
    void'($urandom(seed));
    $display("tk_health_mon: seed %0d, %0d readouts, window %0d sweeps", seed, N_RO, WINDOW);
    errors = 0;
    cycle = 0;
    total_cycles = 0;
    pop_permille = 300;
    apply_enable = 1;
    apply_delay = 0;
    read_busy = 0;
    onset_cycle = -1;
    masked_seen = 0;
    for (int r = 0; r < N_RO; r++) begin
      target[r] = -1;
      level_stuck[r] = 0;
      level_low_left[r] = 0;
      case ($urandom % 4)
        0: rate_ppm[r] = 0;
        1: rate_ppm[r] = 2500;
        2: rate_ppm[r] = 5000;
        default: rate_ppm[r] = 14000;
      endcase
    end
    for (int r = 0; r < N_DIRECTED; r++) rate_ppm[r] = 0;
    rate_ppm[190] = 5000;
    target[RO_EXACT] = HOT_ON;
    target[RO_BELOW] = HOT_ON - 1;
    target[RO_HYST] = 60;
    target[RO_DEAD] = 0;
    target[RO_STUCK] = 10;
    target[RO_FORCE_ON] = 100;
    target[RO_FORCE_OFF] = 10;
    target[RO_TIMED] = 10;
    cfg_override[2*RO_FORCE_ON+:2] = 2'd1;
    cfg_override[2*RO_FORCE_OFF+:2] = 2'd2;
    model_reset(1);

    // Reset from random state
    rst_n = 1'b0;
    run(6);
    rst_n = 1'b1;
    mismatch_checks = 1;

    $display("phase 1: three windows of directed and random rates");
    run(3 * WINDOW_CYCLES);
    expect_flag("readout at exactly HOT_ON is hot", hot[RO_EXACT], v_hot[RO_EXACT], 1);
    expect_flag("readout at HOT_ON - 1 is not hot", hot[RO_BELOW], v_hot[RO_BELOW], 0);
    expect_flag("readout above HOT_ON is hot", hot[RO_HYST], v_hot[RO_HYST], 1);
    expect_flag("silent readout is dead", dead[RO_DEAD], v_dead[RO_DEAD], 1);
    expect_flag("FORCE_ON hot readout is hot", hot[RO_FORCE_ON], v_hot[RO_FORCE_ON], 1);
    expect_flag("FORCE_ON hot readout is not staged", u_dut.staged_reg[RO_FORCE_ON],
                v_staged[RO_FORCE_ON], 0);
    expect_flag("FORCE_ON readout is not masked", ro_mask[RO_FORCE_ON], eff_mask(RO_FORCE_ON), 0);
    expect_flag("FORCE_OFF readout is masked", ro_mask[RO_FORCE_OFF], eff_mask(RO_FORCE_OFF), 1);
    expect_flag("hot readout is masked", ro_mask[RO_EXACT], eff_mask(RO_EXACT), 1);

    // Run the visits lost to a local reset alone
    if (test_name == "health_rate_reset_ecc") begin
      $display("phase 2: corrected rate words at visits lost to a local reset");
      lost_visit_ecc(37, 0, 1);
      run(WINDOW_CYCLES);
      lost_visit_ecc(80, 1, 1);
      run(WINDOW_CYCLES);
      lost_visit_ecc(150, 2, 1);
      run(WINDOW_CYCLES);
      lost_visit_ecc(44, 0, 0);
      run(WINDOW_CYCLES);
      lost_visit_ecc(120, 2, 0);
      run(WINDOW_CYCLES);
      $display("phase 3: corrected count words at the first visit after a local reset");
      fresh_count_ecc(61);
      run(WINDOW_CYCLES);
      fresh_count_ecc(170);
      run(WINDOW_CYCLES);
      $display("rate words corrected %0d for %0d single flips", rate_pulses, rate_singles);
      if (rate_pulses != rate_singles) fail("corrected rate words disagree with the single flips");
      if (errors == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $finish;
      wait (1'b0);
    end

    // Run the words that a visit overwrites unused
    if (test_name == "health_rate_unused_ecc") begin
      $display("phase 2: corrected high times of readouts with a low cycle");
      unused_word_ecc(100, 2);
      unused_word_ecc(180, 2);
      $display("phase 3: corrected last counts at the last visit of a window");
      unused_word_ecc(140, 1);
      unused_word_ecc(170, 1);
      $display("rate words corrected %0d for %0d single flips", rate_pulses, rate_singles);
      if (rate_pulses != rate_singles) fail("corrected rate words disagree with the single flips");
      if (errors == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $finish;
      wait (1'b0);
    end

    // Run the conditioner resets alone
    if (test_name == "health_cond_reset") begin
      $display("phase 2: conditioner local resets with a stuck-high auto-masked readout");
      level_stuck[RO_STUCK] = 1;
      for (int k = 0; k < 4 * WINDOW_CYCLES && !(ro_mask[RO_STUCK] && stuck[RO_STUCK]); k++) step();
      expect_flag("stuck-high readout is masked", ro_mask[RO_STUCK], eff_mask(RO_STUCK), 1);
      begin
        int offsets[6] = '{-200, -17, -10, -1, 0, 1};
        for (int k = 0; k < 6; k++) cond_reset_stuck(RO_STUCK, offsets[k]);
      end
      level_stuck[RO_STUCK] = 0;
      run(2 * WINDOW_CYCLES);
      expect_flag("released readout is not stuck", stuck[RO_STUCK], v_stuck[RO_STUCK], 0);
      if (errors == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $finish;
      wait (1'b0);
    end

    // Read HM_STATUS around the visits that end a window, and time the longest reads
    if (test_name == "health_status_window") begin
      $display("phase 2: HM_STATUS reads with PENABLE from %s to %s, v a window end",
               relative("v", PENABLE_FIRST), relative("v", PENABLE_LAST));
      read_enable = 0;
      while (read_busy) step();
      for (int r = STATUS_FIRST; r < N_RO; r++) begin
        rate_ppm[r] = 0;
        target_low[r] = 20 + 3 * (r - STATUS_FIRST);
        target_high[r] = target_low[r] + 9;
        target[r] = target_low[r];
      end
      repeat (2 * WINDOW_CYCLES) status_step();
      for (int r = N_RO - 1; r >= STATUS_FIRST; r--) begin
        for (int offset = PENABLE_FIRST; offset <= PENABLE_LAST; offset++) begin
          if (r == N_RO - 1 || offset == -3 || offset == -1 || offset == 0) status_read(r, offset);
        end
      end

      $display("phase 3: longest HM_STATUS waits, bound %0d cycles from the request",
               READ_WAIT_MAX);
      for (int r = STATUS_FIRST; r < N_RO; r++) begin
        for (int phase = SWEEP - 3; phase < SWEEP; phase++) timed_read(r, phase);
        for (int phase = N_RO - 4; phase <= N_RO + 2; phase++) timed_read(r, phase);
      end
      timed_read(0, SWEEP - 2);
      timed_read(N_RO / 2, 40);
      $display("  longest wait %0d cycles from the request, so PREADY %0d cycles after PENABLE",
               longest_wait, longest_wait + 2);
      if (longest_wait != READ_WAIT_MAX)
        fail($sformatf("longest wait %0d cycles, expected exactly %0d", longest_wait,
                       READ_WAIT_MAX));

      $display("phase 4: HM_STATUS reads requested at the end of a local reset");
      begin
        longint ack_delay;
        reset_read(N_RO - 2, SWEEP - 2, ack_delay);
        if (ack_delay != INIT_WAIT + READ_WAIT_MAX)
          fail($sformatf("the read behind the sweep slots answered in %s, expected %s",
                         relative("s", ack_delay + 1),
                         relative("s", INIT_WAIT + READ_WAIT_MAX + 1)));
        run(WINDOW_CYCLES);
        reset_read(0, N_RO + 10, ack_delay);
        if (ack_delay != INIT_WAIT + 3)
          fail($sformatf("the read in a spare slot answered in %s, expected %s",
                         relative("s", ack_delay + 1), relative("s", INIT_WAIT + 4)));
      end
      run(SWEEP);
      $display("checked %0d window-end reads", status_reads);
      if (errors == 0) $display("PASS %s", test_name);
      else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
      $finish;
      wait (1'b0);
    end

    $display("phase 2: hysteresis, dead recovery, stuck high, masking delay");
    target[RO_HYST] = 30;
    target[RO_DEAD] = 4;
    level_stuck[RO_STUCK] = 1;
    target[RO_TIMED] = -1;
    rate_ppm[RO_TIMED] = 500000;
    onset_cycle = cycle;
    for (int k = 0; k < 2 * WINDOW_CYCLES; k++) begin
      step();
      if (!masked_seen && ro_mask[RO_TIMED]) begin
        masked_seen = 1;
        $display("  hot readout masked %0d cycles after onset", cycle - onset_cycle);
        if (cycle - onset_cycle > 2 * WINDOW_CYCLES) fail("hot readout masked too late");
      end
    end
    if (!masked_seen) fail("hot readout not masked within two rate windows");
    expect_flag("hot readout between HOT_OFF and HOT_ON stays hot", hot[RO_HYST], v_hot[RO_HYST],
                1);
    expect_flag("dead readout between DEAD_ON and DEAD_OFF stays dead", dead[RO_DEAD],
                v_dead[RO_DEAD], 1);
    expect_flag("stuck-high readout is stuck", stuck[RO_STUCK], v_stuck[RO_STUCK], 1);
    expect_flag("stuck-high readout is masked", ro_mask[RO_STUCK], eff_mask(RO_STUCK), 1);

    $display("phase 2b: one-cycle lows keep a stuck readout stuck, two-cycle lows restart it");
    begin
      int offsets[6] = '{-1, 0, 1, 100, -2, 255};
      longint visit;
      bit lost;
      lost = 0;
      for (int k = 0; k < 6; k++) begin
        drive_low(RO_STUCK, offsets[k], 1, visit);
        run_until(visit + offsets[k] + 20, RO_STUCK, lost);
      end
      // Low, high, low
      drive_low(RO_STUCK, 50, 1, visit);
      step();
      level_low_left[RO_STUCK] = 1;
      run_until(visit + 2 * SWEEP, RO_STUCK, lost);
      expect_flag("stuck readout with one-cycle lows stays stuck", stuck[RO_STUCK] && !lost,
                  v_stuck[RO_STUCK], 1);

      // A low in v - 1 and v restarts the high time at the next visit
      lost = 0;
      drive_low(RO_STUCK, -1, 2, visit);
      run_until(visit + 8, RO_STUCK, lost);
      expect_flag("low in v - 1 and v leaves the visit at v stuck", stuck[RO_STUCK] && !lost,
                  v_stuck[RO_STUCK], 1);
      run_until(visit + SWEEP + 8, RO_STUCK, lost);
      expect_flag("low in v - 1 and v clears stuck at the next visit", stuck[RO_STUCK],
                  v_stuck[RO_STUCK], 0);

      // A low in v - 2 and v - 1 restarts it at v
      for (int k = 0; k < 12 * SWEEP && !stuck[RO_STUCK]; k++) step();
      expect_flag("readout stuck again", stuck[RO_STUCK], v_stuck[RO_STUCK], 1);
      drive_low(RO_STUCK, -2, 2, visit);
      run(10);
      expect_flag("low in v - 2 and v - 1 clears stuck at v", stuck[RO_STUCK], v_stuck[RO_STUCK], 0);
      for (int k = 0; k < 12 * SWEEP && !stuck[RO_STUCK]; k++) step();
      expect_flag("readout stuck once more", stuck[RO_STUCK], v_stuck[RO_STUCK], 1);
    end

    target[RO_HYST] = 10;
    target[RO_DEAD] = 10;
    level_stuck[RO_STUCK] = 0;
    run(2 * WINDOW_CYCLES);
    expect_flag("hot readout below HOT_OFF clears", hot[RO_HYST], v_hot[RO_HYST], 0);
    expect_flag("dead readout above DEAD_OFF clears", dead[RO_DEAD], v_dead[RO_DEAD], 0);
    expect_flag("released readout is not stuck", stuck[RO_STUCK], v_stuck[RO_STUCK], 0);

    $display("phase 3: log overflow with every readout dead and no pops");
    pop_permille = 0;
    cfg_dead_on  = 24'd1000;
    cfg_dead_off = 24'd1000;
    for (int k = 0; k < WINDOW_CYCLES + SWEEP; k++) begin
      step();
      if (!burst_done && masklog_overflow >= 5) begin
        burst_done   = 1;
        pop_permille = 1000;
        run(8);
        pop_permille = 0;
      end
    end
    $display("  log holds %0d, dropped %0d", masklog_level, masklog_overflow);
    if (masklog_overflow == 0) fail("log overflow not reached");
    $display("phase 4: push and pop together on a full log");
    pop_permille = 1000;
    cfg_dead_on  = 24'(DEAD_ON);
    cfg_dead_off = 24'(DEAD_OFF);
    run(WINDOW_CYCLES + SWEEP);
    pop_permille = 300;

    $display("phase 5: local reset in mid-sweep keeps the active auto-mask");
    // End the reset at phase 190 and read readout 190 at once, so the read meets the last
    // write-back of the first pass after the reset
    read_enable = 0;
    while (read_busy || (cycle % longint'(SWEEP)) != 174) step();
    begin
      logic [N_RO-1:0] mask_before;
      mask_before = automask;
      apply_enable = 0;
      local_rst = 1'b1;
      run(16);
      local_rst = 1'b0;
      rate_rd_req = 1'b1;
      rate_rd_addr = 8'd190;
      read_busy = 1;
      read_wait = 0;
      read_hist.delete();
      read_enable = 1;
      if (automask !== mask_before) fail("local reset changed the active auto-mask");
      else $display("  ok: active auto-mask kept");
      run(300);
      apply_enable = 1;
    end
    run(2 * WINDOW_CYCLES);

    $display("phase 5b: local reset with a stuck-high auto-masked readout and unread log entries");
    level_stuck[RO_STUCK] = 1;
    for (int k = 0; k < 4 * WINDOW_CYCLES && !(ro_mask[RO_STUCK] && stuck[RO_STUCK]); k++) step();
    if (!ro_mask[RO_STUCK]) fail("stuck-high readout not masked before the reset");
    // Toggle auto-mask to fill the log past its depth with nobody popping
    pop_permille = 0;
    cfg_automask_en = 1'b0;
    run(SWEEP);
    cfg_automask_en = 1'b1;
    run(SWEEP);
    for (int k = 0; k < 4 * SWEEP && !ro_mask[RO_STUCK]; k++) step();
    read_enable = 0;
    while (read_busy || (cycle % longint'(SWEEP)) != 0) step();
    begin
      int level_before;
      int dropped_before;
      bit unmasked;
      level_before = int'(masklog_level);
      dropped_before = int'(masklog_overflow);
      $display("  before the reset: log holds %0d, dropped %0d", level_before, dropped_before);
      if (level_before == 0) fail("no unread log entries before the reset");
      // The reset covers the visit phase of the stuck readout, so that visit is lost
      local_rst = 1'b1;
      run(16);
      local_rst = 1'b0;
      if (int'(masklog_level) < level_before || int'(masklog_overflow) < dropped_before)
        fail("the local reset lost mask-log entries or the dropped count");
      unmasked = 0;
      for (int k = 0; k < 2 * WINDOW_CYCLES; k++) begin
        step();
        if (!ro_mask[RO_STUCK] || !u_dut.staged_reg[RO_STUCK] || !stuck[RO_STUCK]) unmasked = 1;
      end
      if (unmasked) fail("stuck-high readout unmasked after the local reset");
      else $display("  ok: stuck readout stayed masked, log and dropped count kept");
      read_enable = 1;
      pop_permille = 300;
    end

    $display("phase 5c: bypass copy upset at a first visit after a local reset");
    read_enable = 0;
    while (read_busy) step();
    begin
      int target_ro;
      bit clean_seen;
      local_rst = 1'b1;
      run(16);
      local_rst = 1'b0;
      // Pick a read whose bypass record differs from the visited readout in three index bits
      target_ro = -1;
      for (int k = 0; k < 200 && target_ro < 0; k++) begin
        step();
        if (u_dut.sweep_slot && u_dut.ram_rd_en &&
            $countones(u_dut.ram_rd_addr ^ `TK_RATE_RAM.wr_addr_reg) >= 3)
          target_ro = int'(u_dut.ram_rd_addr);
      end
      if (target_ro < 0) fail("no read with a record three index bits away");
      else begin
        upset_bypass(target_ro);
        clean_seen = 0;
        for (int k = 0; k < 8; k++) begin
          step();
          if (u_dut.add_valid_reg && int'(u_dut.add_idx_reg) == target_ro &&
              u_dut.add_fresh_reg && !u_dut.count_bad && !u_dut.last_bad && !u_dut.high_bad)
            clean_seen = 1;
        end
        if (!clean_seen) fail($sformatf("the visit of readout %0d did not read its own record",
                                        target_ro));
        else $display("  ok: the first visit of readout %0d read its own record", target_ro);
      end
      read_enable = 1;
      run(2 * WINDOW_CYCLES);
    end

    $display("phase 5d: HM_WINDOW changes in mid-sweep and at a sweep end");
    while (m_sweep != 6 || (cycle % longint'(SWEEP)) != 100) step();
    cfg_window = 16'(m_sweep - 1);
    $display("  window %0d at sweep %0d, phase 100", cfg_window, m_sweep);
    run(3 * WINDOW_CYCLES / 2);
    while ((cycle % longint'(SWEEP)) != 255) step();
    cfg_window = 16'(WINDOW + 3);
    $display("  window %0d at sweep %0d, phase 255", cfg_window, m_sweep);
    run(SWEEP + 7);
    cfg_window = 16'(WINDOW);
    run(2 * WINDOW_CYCLES);

    $display("phase 5e: rate memory upsets at the visits of a stuck-high readout");
    read_enable = 0;
    while (read_busy) step();
    begin
      int ro;
      int kind;
      longint onset;
      bit masked;
      ro = N_DIRECTED;
      target[ro] = 10;
      run(2 * WINDOW_CYCLES);
      if (ro_mask[ro]) fail($sformatf("readout %0d masked before its onset", ro));
      level_stuck[ro] = 1;
      onset = cycle;
      masked = 0;
      kind = 0;
      while (!masked && cycle - onset < 2 * WINDOW_CYCLES) begin
        case (kind % 3)
          0: upset_write(ro, 0);
          1: upset_write(ro, 1);
          default: begin
            while (!(u_dut.sweep_slot && u_dut.ram_rd_en && int'(u_dut.ram_rd_addr) == ro)) step();
            upset_bypass(ro);
          end
        endcase
        kind++;
        for (int k = 0; k < SWEEP / 2 && !masked; k++) begin
          step();
          masked = ro_mask[ro];
        end
      end
      if (!masked) fail($sformatf("stuck readout %0d not masked within two rate windows", ro));
      else $display("  ok: readout %0d masked %0d cycles after onset, as the model, with %0d upsets",
                    ro, cycle - onset, kind);
      read_enable = 1;
      run(WINDOW_CYCLES);
    end

    $display("phase 5f: bypass copy upsets after the memory read of HM_STATUS accesses");
    read_enable = 0;
    while (read_busy) step();
    for (int k = 0; k < 24; k++) begin
      int wait_cycles;
      // Request while the sweep holds the memory, so the read is issued in a later cycle
      while ((cycle % longint'(SWEEP)) >= longint'(N_RO - 16)) step();
      rate_rd_req = 1'b1;
      rate_rd_addr = 8'((k < 8) ? N_DIRECTED : $urandom % N_RO);
      read_busy = 1;
      read_wait = 0;
      read_hist.delete();
      wait_cycles = 0;
      do begin
        step();
        wait_cycles++;
      end while (!(u_dut.ram_rd_en && !u_dut.sweep_slot) && wait_cycles < 600);
      if (wait_cycles >= 600) fail("HM_STATUS read not issued to the memory");
      step();
      upset_rate_copy(1, 0);
      while (read_busy) step();
      run($urandom % 64);
    end
    $display("  ok: 24 HM_STATUS reads with a bypass copy upset");
    read_enable = 1;
    level_stuck[N_DIRECTED] = 0;
    target[N_DIRECTED] = -1;
    run(2 * WINDOW_CYCLES);

    $display("phase 6: upset in one copy of the auto-mask triplet");
    for (int k = 0; k < 20; k++) begin
      logic [7:0] bit_index;
      run(500 + ($urandom % 500));
      bit_index = 8'($urandom % N_RO);
      u_dut.u_automask.copy1_reg[bit_index] = ~u_dut.u_automask.copy1_reg[bit_index];
      mismatch_due[cycle+1] = 1'b1;
      upsets_done++;
    end
    run(WINDOW_CYCLES);

    $display("phase 7: random override and threshold changes, with short lows on stuck readouts");
    low_ppm = 1000;
    for (int k = 0; k < 6; k++) begin
      for (int r = N_DIRECTED; r < N_RO; r++) begin
        if (($urandom % 8) == 0) cfg_override[2*r+:2] = 2'($urandom % 3);
        if (($urandom % 6) == 0) rate_ppm[r] = $urandom % 20000;
        if (($urandom % 40) == 0) level_stuck[r] = ~level_stuck[r];
      end
      cfg_automask_en = ($urandom % 5) != 0;
      run(WINDOW_CYCLES / 2 + ($urandom % WINDOW_CYCLES));
    end

    low_ppm = 0;
    run(4);

    $display("phase 7b: upsets into triplets, rate words and mask-log entries");
    for (int r = N_DIRECTED; r < N_RO; r++) cfg_override[2*r+:2] = 2'd0;
    cfg_automask_en = 1'b1;
    begin
      int cycles_before;
      int upsets_before;
      cycles_before = mismatch_cycles;
      upsets_before = upsets_done;
      for (int k = 0; k < 80; k++) begin
        run(60 + ($urandom % 200));
        upset_triplet();
      end
      run(2);
      if (mismatch_cycles - cycles_before != upsets_done - upsets_before)
        fail($sformatf("%0d mismatch cycles for %0d triplet flips", mismatch_cycles - cycles_before,
                       upsets_done - upsets_before));
      else $display("  ok: %0d triplet flips corrected, one mismatch cycle each",
                    upsets_done - upsets_before);
      // Flip the last level of a stuck and a chattering readout, half of them in a one-cycle low
      cycles_before = mismatch_cycles;
      upsets_before = upsets_done;
      level_stuck[RO_STUCK] = 1;
      for (int k = 0; k < 32; k++) begin
        run(20 + ($urandom % 300));
        if (k % 2 == 0) level_low_left[RO_STUCK] = 1;
        step();
        upset_last_level((k % 4 == 3) ? RO_TIMED : RO_STUCK);
      end
      run(2);
      if (mismatch_cycles - cycles_before != upsets_done - upsets_before)
        fail($sformatf("%0d mismatch cycles for %0d last-level flips", mismatch_cycles - cycles_before,
                       upsets_done - upsets_before));
      else $display("  ok: %0d last-level flips corrected, one mismatch cycle each",
                    upsets_done - upsets_before);
      // One word at a time, so every flip meets its visit before the next, which counts it
      cycles_before = mismatch_cycles;
      for (int k = 0; k < 40; k++) begin
        int r;
        int s;
        int pulses_before;
        r = $urandom % N_RO;
        s = $urandom % 3;
        pulses_before = rate_pulses;
        upset_rate(r, s, 1);
        rate_singles++;
        run(SWEEP);
        if (rate_pulses - pulses_before != 1 || rate_pulse_bits != 3'(1 << s) ||
            rate_pulse_cycle % longint'(SWEEP) != longint'(r + 2))
          fail($sformatf("word %0d of readout %0d: %0d corrections, last bits %b at phase %0d, expected the write-back at %0d",
                         s, r, rate_pulses - pulses_before, rate_pulse_bits,
                         rate_pulse_cycle % longint'(SWEEP), r + 2));
      end
      if (mismatch_cycles != cycles_before)
        fail($sformatf("%0d mismatch cycles for corrected rate words", mismatch_cycles - cycles_before));
      else $display("  ok: 40 corrected rate words, no mismatch cycle");
    end
    begin
      bit unmasked;
      upset_rate(RO_STUCK, 2, 2);
      upset_rate(RO_EXACT, 0, 2);
      upset_rate(RO_HYST, 1, 2);
      upset_rate(RO_DEAD, 0, 2);
      run(SWEEP);
      read_enable = 0;
      upset_write(RO_STUCK, 1);
      run(SWEEP);
      upset_write(RO_EXACT, 1);
      unmasked = 0;
      for (int k = 0; k < 2 * WINDOW_CYCLES; k++) begin
        step();
        if (!ro_mask[RO_STUCK]) unmasked = 1;
      end
      read_enable = 1;
      if (unmasked) fail("an uncorrectable record or a write address upset unmasked the stuck readout");
      else $display("  ok: uncorrectable records and write address upsets staged no mask change");
    end
    begin
      pop_permille = 0;
      cfg_automask_en = 1'b0;
      run(SWEEP);
      cfg_automask_en = 1'b1;
      run(SWEEP);
      if (m_log.size() < 4) fail("too few mask-log entries for the log upsets");
      upset_log(0, 1);
      upset_log(2, 2);
      run(3);
      if (masklog_uncorr) fail("a single flip made the mask-log head uncorrectable");
      for (int k = 0; k < 3; k++) begin
        pop_permille = 1000;
        run(1);
        pop_permille = 0;
        run(3);
        if (k == 1 && !masklog_uncorr) fail("a double flip was not reported at the mask-log head");
      end
      $display("  ok: corrected mask-log head read exactly, uncorrectable entry reported");
      pop_permille = 300;
      run(WINDOW_CYCLES);
    end
    begin
      int scrubs_before;
      int level_before;
      logic [2*N_RO-1:0] saved_override;
      pop_permille = 0;
      read_enable = 0;
      saved_override = cfg_override;
      for (int r = 0; r < N_RO; r++) cfg_override[2*r+:2] = 2'd1;
      run(2 * SWEEP);
      if (m_log.size() < 3) fail("too few mask-log entries for the walk case");
      level_before = m_log.size();
      scrubs_before = masklog_scrubs;
      upset_log_bit(1, 4);
      run(2 * LOG_DEPTH + 3);
      upset_log_bit(1, 33);
      run(2 * LOG_DEPTH + 3);
      if (m_log.size() != level_before) fail("the mask log changed during the walk case");
      if (masklog_scrubs - scrubs_before != 2)
        fail($sformatf("%0d mask-log write-backs for two spaced upsets, expected 2",
                       masklog_scrubs - scrubs_before));
      pop_permille = 1000;
      run(1);
      pop_permille = 0;
      run(3);
      if (masklog_uncorr) fail("the mask-log entry hit twice, a walk apart, reads uncorrectable");
      else $display("  ok: mask-log entry hit twice, %0d cycles apart, reads as logged",
                    2 * LOG_DEPTH + 3);
      cfg_override = saved_override;
      read_enable = 1;
      pop_permille = 300;
      run(WINDOW_CYCLES);
    end

    $display("phase 8: sweep pointer out of step until the local reset");
    read_enable = 0;
    while (read_busy) step();
    begin
      logic [15:0] stuck_sweep;
      int beats_before;
      checks_off = 1;
      $assertoff;
      stuck_sweep = u_dut.sweep ^ 16'h8080;
      u_dut.u_sweep.copy0_reg = stuck_sweep;
      u_dut.u_sweep.copy1_reg = stuck_sweep;
      u_dut.u_sweep.copy2_reg = stuck_sweep;
      beats_before = beats_seen;
      run(3 * SWEEP);
      if (beats_seen != beats_before) fail("heartbeat while the sweep is out of step");
      else $display("  ok: no heartbeat for %0d cycles", 3 * SWEEP);
      local_rst = 1'b1;
      run(16);
      local_rst = 1'b0;
      beats_before = beats_seen;
      run(SWEEP);
      if (!u_dut.sweep_in_step || beats_seen - beats_before != SWEEP / 32)
        fail($sformatf("%0d beats in a sweep after the local reset", beats_seen - beats_before));
      else $display("  ok: in step and beating after the local reset");
    end

    $display("phase 9: global reset in mid-traffic");
    rst_n = 1'b0;
    run(5);
    rst_n = 1'b1;
    cycle = 0;
    $asserton;
    checks_off = 0;
    read_enable = 1;
    run(2 * WINDOW_CYCLES);

    $display("checked %0d reads, %0d popped log entries, %0d upsets, %0d cycles", reads_checked,
             log_entries_checked, upsets_done, total_cycles);
    if (reads_checked < 50) fail("too few HM_STATUS reads checked");
    if (log_entries_checked < 50) fail("too few log entries checked");
    $display("rate words corrected %0d for %0d single flips, mask-log write-backs %0d", rate_pulses,
             rate_singles, masklog_scrubs);
    if (rate_pulses != rate_singles) fail("corrected rate words disagree with the single flips");
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
