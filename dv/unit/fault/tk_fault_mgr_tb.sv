// Watchdog and fault manager unit test

`timescale 1ns / 1ps

module tk_fault_mgr_tb;

  localparam int NU = 11;
  localparam int N_SRC = NU + 6;
  localparam int RESET_CYCLES = 16;
  localparam int SETTLE_CYCLES = 128;
  localparam int DEPTH = 32;
  localparam longint MAX_CYCLES = 600000;

  localparam int MODE_RUN = 0;
  localparam int MODE_RESET = 1;
  localparam int MODE_SETTLE = 2;

  // DUT ports
  logic clk;
  logic rst_n = 1'b0;
  logic [NU-1:0] heartbeat = '0;
  logic [47:0] time_tag = '0;
  logic [NU*16-1:0] cfg_timeout = '0;
  logic [3:0] cfg_limit = 4'd0;
  logic [23:0] cfg_window = 24'd0;
  logic irq_enable = 1'b0;
  logic cfg_ecc_fault = 1'b0;
  logic cfg_crc_fault = 1'b0;
  logic l1_ecc_fault = 1'b0;
  logic l2_ecc_fault = 1'b0;
  logic flight_ecc_fault = 1'b0;
  logic safe_mode = 1'b0;
  logic pop = 1'b0;
  wire [NU-1:0] unit_rst;
  wire [NU-1:0] unit_settle;
  wire front_inhibit;
  wire safe_request;
  wire fault_valid;
  wire [3:0] fault_unit;
  wire [3:0] fault_cause;
  wire [47:0] fault_time;
  wire [5:0] fault_level;
  wire [15:0] fault_overflow;
  wire [15:0] reset_count;
  wire fault_irq;
  wire fault_uncorr;
  wire fault_scrubbed;
  wire tmr_mismatch;

  tk_fault_mgr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .heartbeat_i     (heartbeat),
      .time_tag_i      (time_tag),
      .cfg_timeout_i   (cfg_timeout),
      .cfg_limit_i     (cfg_limit),
      .cfg_window_i    (cfg_window),
      .irq_enable_i    (irq_enable),
      .cfg_ecc_fault_i (cfg_ecc_fault),
      .cfg_crc_fault_i (cfg_crc_fault),
      .l1_ecc_fault_i  (l1_ecc_fault),
      .l2_ecc_fault_i  (l2_ecc_fault),
      .flight_ecc_fault_i(flight_ecc_fault),
      .safe_mode_i     (safe_mode),
      .pop_i           (pop),
      .unit_rst_o      (unit_rst),
      .unit_settle_o   (unit_settle),
      .front_inhibit_o (front_inhibit),
      .safe_request_o  (safe_request),
      .fault_valid_o   (fault_valid),
      .fault_unit_o    (fault_unit),
      .fault_cause_o   (fault_cause),
      .fault_time_o    (fault_time),
      .fault_level_o   (fault_level),
      .fault_overflow_o(fault_overflow),
      .reset_count_o   (reset_count),
      .fault_uncorr_o  (fault_uncorr),
      .fault_scrubbed_o(fault_scrubbed),
      .fault_irq_o     (fault_irq),
      .tmr_mismatch_o  (tmr_mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model
  typedef struct {
    int unit;
    int cause;
    longint tag;
  } entry_t;

  int m_mode[NU];
  int m_count[NU];
  bit m_pending[N_SRC];
  bit m_safe_seen;
  int m_timer;
  int m_safe_count;
  int m_resets;
  int m_drops;
  bit m_request;
  entry_t m_log[$];

  // Storage slots and the walk: flips held by each slot, and what the walk read last cycle
  int m_rd;
  int m_wr;
  int m_flips[DEPTH];
  bit w_held;
  bit w_single;
  bit w_pushed;
  int w_slot;
  int m_scrubs;
  int scrubs_seen;
  bit scrub_sample;

  longint cycle;
  longint total_cycles;
  int errors;
  string first_error;

  // Stimulus state
  int beat_period[NU];
  bit silent[NU];
  longint last_beat[NU];
  int pop_permille;
  int fault_permille;
  int entries_checked;
  int upsets_done;
  int mismatch_edges;
  bit mismatch_last;
  longint all_faults_at = -1;

  // One WD_TIMEOUT change, driven in the first cycle that the active set holds it
  longint timeout_change_at = -1;
  int timeout_change_unit;
  int timeout_change_value;

  function automatic int timeout_of(int u);
    return int'(cfg_timeout[16*u+:16]);
  endfunction

  task automatic fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  task automatic model_reset();
    for (int u = 0; u < NU; u++) begin
      m_mode[u]  = MODE_RUN;
      m_count[u] = 0;
    end
    for (int s = 0; s < N_SRC; s++) m_pending[s] = 0;
    m_safe_seen = 0;
    m_timer = 0;
    m_safe_count = 0;
    m_resets = 0;
    m_drops = 0;
    m_request = 0;
    m_log.delete();
    m_rd = 0;
    m_wr = 0;
    for (int k = 0; k < DEPTH; k++) m_flips[k] = 0;
    w_held = 0;
    w_single = 0;
    w_pushed = 0;
    w_slot = 0;
  endtask

  // Source to unit and cause, in the logging order
  function automatic entry_t source_entry(int s);
    entry_t e;
    e.tag = longint'(time_tag);
    if (s < NU) begin
      e.unit  = s;
      e.cause = 1;
    end else if (s == NU) begin
      e.unit  = 8;
      e.cause = 2;
    end else if (s == NU + 1) begin
      e.unit  = 8;
      e.cause = 3;
    end else if (s == NU + 2) begin
      e.unit  = 5;
      e.cause = 4;
    end else if (s == NU + 3) begin
      e.unit  = 6;
      e.cause = 4;
    end else if (s == NU + 4) begin
      e.unit  = 7;
      e.cause = 6;
    end else begin
      e.unit  = 15;
      e.cause = 5;
    end
    return e;
  endfunction

  // Advance the model over one cycle with the inputs of that cycle
  task automatic model_step();
    bit timeout[NU];
    bit raise[N_SRC];
    int starts;
    int grant;
    int sum;
    bit hit;
    bit pushed;
    bit scrub;
    if (!rst_n) begin
      model_reset();
      return;
    end

    // Watchdogs
    starts = 0;
    for (int u = 0; u < NU; u++) begin
      timeout[u] = 0;
      case (m_mode[u])
        MODE_RUN: begin
          if (heartbeat[u]) m_count[u] = 0;
          else if (m_count[u] + 1 >= timeout_of(u)) begin
            timeout[u] = 1;
            m_mode[u]  = MODE_RESET;
            m_count[u] = 0;
            starts++;
          end else m_count[u]++;
        end
        MODE_RESET: begin
          if (m_count[u] == RESET_CYCLES - 1) begin
            m_mode[u]  = MODE_SETTLE;
            m_count[u] = 0;
          end else m_count[u]++;
        end
        default: begin
          if (m_count[u] == SETTLE_CYCLES - 1) begin
            m_mode[u]  = MODE_RUN;
            m_count[u] = 0;
          end else m_count[u]++;
        end
      endcase
    end

    // Fault sources
    for (int u = 0; u < NU; u++) raise[u] = timeout[u];
    raise[NU] = cfg_ecc_fault;
    raise[NU+1] = cfg_crc_fault;
    raise[NU+2] = l1_ecc_fault;
    raise[NU+3] = l2_ecc_fault;
    raise[NU+4] = flight_ecc_fault;
    raise[NU+5] = safe_mode && !m_safe_seen;
    m_safe_seen = safe_mode;

    // Log one pending fault per cycle
    grant = -1;
    for (int s = N_SRC - 1; s >= 0; s--) if (m_pending[s]) grant = s;
    pushed = grant >= 0 && (m_log.size() < DEPTH || (pop && m_log.size() > 0));

    // Walk: write back the slot read last cycle, then read slot cycle mod DEPTH
    scrub = w_held && w_single && !w_pushed && !pushed;
    if (scrub_sample !== scrub)
      fail($sformatf("log write-back %b, model %b (slot %0d)", scrub_sample, scrub, w_slot));
    if (scrub) begin
      m_flips[w_slot] = 0;
      m_scrubs++;
    end
    w_slot = int'(cycle % DEPTH);
    w_held = ((w_slot - m_rd + DEPTH) % DEPTH) < m_log.size();
    w_single = m_flips[w_slot] == 1;
    w_pushed = pushed;

    if (pop && m_log.size() > 0) begin
      void'(m_log.pop_front());
      m_rd = (m_rd + 1) % DEPTH;
    end
    if (grant >= 0) begin
      if (pushed) begin
        m_log.push_back(source_entry(grant));
        m_flips[m_wr] = 0;
        m_wr = (m_wr + 1) % DEPTH;
      end else m_drops++;
      m_pending[grant] = 0;
    end
    for (int s = 0; s < N_SRC; s++) begin
      if (raise[s] && m_pending[s]) m_drops++;
      if (raise[s]) m_pending[s] = 1;
    end
    if (m_drops > 65535) m_drops = 65535;

    // Resets per window period and the safe request
    sum = ((m_timer == 0) ? 0 : m_safe_count) + starts;
    hit = cfg_limit != 0 && sum >= int'(cfg_limit);
    m_safe_count = (hit || cfg_limit == 0) ? 0 : sum;
    m_request = hit || cfg_ecc_fault || cfg_crc_fault;
    m_timer = (m_timer + 1 >= int'(cfg_window)) ? 0 : m_timer + 1;
    m_resets = (m_resets + starts) % 65536;
  endtask

  task automatic check_outputs();
    bit inhibit;
    if (!rst_n) return;
    for (int u = 0; u < NU; u++) begin
      if (unit_rst[u] !== (m_mode[u] == MODE_RESET))
        fail($sformatf("unit_rst[%0d] %b, model mode %0d", u, unit_rst[u], m_mode[u]));
      if (unit_settle[u] !== (m_mode[u] != MODE_RUN))
        fail($sformatf("unit_settle[%0d] %b, model mode %0d", u, unit_settle[u], m_mode[u]));
    end
    inhibit = m_mode[0] != MODE_RUN || m_mode[1] != MODE_RUN || m_mode[3] != MODE_RUN ||
        m_mode[7] != MODE_RUN;
    if (front_inhibit !== inhibit)
      fail($sformatf("front_inhibit %b, model %b", front_inhibit, inhibit));
    if (safe_request !== m_request)
      fail($sformatf("safe_request %b, model %b", safe_request, m_request));
    if (u_dut.period_start !== (m_timer == 0))
      fail($sformatf("period start %b, model timer %0d", u_dut.period_start, m_timer));
    if (int'(reset_count) != m_resets)
      fail($sformatf("reset_count %0d, model %0d", reset_count, m_resets));
    if (int'(fault_overflow) != m_drops)
      fail($sformatf("fault_overflow %0d, model %0d", fault_overflow, m_drops));
    if (int'(fault_level) != m_log.size())
      fail($sformatf("fault_level %0d, model %0d", fault_level, m_log.size()));
    if (fault_valid !== (m_log.size() > 0)) fail("fault_valid disagrees with the model");
    if (fault_irq !== (irq_enable && m_log.size() > 0))
      fail($sformatf("fault_irq %b, model %b", fault_irq, irq_enable && m_log.size() > 0));
    if (m_log.size() > 0 && fault_uncorr !== (m_flips[m_rd] >= 2))
      fail($sformatf("fault_uncorr %b, model flips %0d", fault_uncorr, m_flips[m_rd]));
    if (m_log.size() == 0 && fault_uncorr) fail("fault_uncorr with the log empty");
    if (m_log.size() > 0 && m_flips[m_rd] < 2) begin
      if (int'(fault_unit) != m_log[0].unit || int'(fault_cause) != m_log[0].cause ||
          fault_time !== 48'(m_log[0].tag))
        fail($sformatf(
             "head unit %0d cause %0d time %0d, model unit %0d cause %0d time %0d",
             fault_unit,
             fault_cause,
             fault_time,
             m_log[0].unit,
             m_log[0].cause,
             m_log[0].tag
             ));
      if (pop) entries_checked++;
    end
  endtask

  // Heartbeats from every unit that is not silenced
  task automatic drive_heartbeats();
    for (int u = 0; u < NU; u++) begin
      heartbeat[u] = !silent[u] && ((cycle % longint'(beat_period[u])) == longint'(u % beat_period[u]));
      if (heartbeat[u]) last_beat[u] = cycle;
    end
  endtask

  task automatic drive_faults();
    cfg_ecc_fault = ($urandom % 100000) < fault_permille / 20;
    cfg_crc_fault = ($urandom % 100000) < fault_permille / 20;
    l1_ecc_fault  = ($urandom % 1000) < fault_permille;
    l2_ecc_fault  = ($urandom % 1000) < fault_permille;
    flight_ecc_fault = ($urandom % 1000) < fault_permille;
    if (cycle == all_faults_at) begin
      cfg_ecc_fault = 1'b1;
      cfg_crc_fault = 1'b1;
      l1_ecc_fault = 1'b1;
      l2_ecc_fault = 1'b1;
      flight_ecc_fault = 1'b1;
      safe_mode = 1'b1;
    end
  endtask

  task automatic step();
    @(posedge clk);
    model_step();
    if (rst_n) cycle++;
    total_cycles++;
    if (total_cycles > MAX_CYCLES) begin
      $display("FAIL %s: cycle watchdog expired", test_name);
      $finish;
    end
    @(negedge clk);
    time_tag = 48'h0ABC_0000_0000 + 48'(cycle * 7);
    drive_heartbeats();
    drive_faults();
    if (cycle == timeout_change_at)
      cfg_timeout[16*timeout_change_unit+:16] = 16'(timeout_change_value);
    pop = ($urandom % 1000) < pop_permille;
    #1;
    check_outputs();
    scrub_sample = fault_scrubbed;
    if (rst_n && fault_scrubbed) scrubs_seen++;
    if (tmr_mismatch && !mismatch_last) mismatch_edges++;
    mismatch_last = tmr_mismatch;
  endtask

  task automatic run(int n);
    repeat (n) step();
  endtask

  // Flip one bit of one copy of a watchdog triplet
  task automatic upset();
    int u;
    int b;
    int c;
    u = $urandom % (NU + 3);
    c = $urandom % 3;
    if (u == NU) begin
      b = $urandom % $bits(u_dut.u_state.copy0_reg);
      case (c)
        0: u_dut.u_state.copy0_reg[b] = ~u_dut.u_state.copy0_reg[b];
        1: u_dut.u_state.copy1_reg[b] = ~u_dut.u_state.copy1_reg[b];
        default: u_dut.u_state.copy2_reg[b] = ~u_dut.u_state.copy2_reg[b];
      endcase
    end else if (u == NU + 1) begin
      b = $urandom % $bits(u_dut.u_timer.copy0_reg);
      case (c)
        0: u_dut.u_timer.copy0_reg[b] = ~u_dut.u_timer.copy0_reg[b];
        1: u_dut.u_timer.copy1_reg[b] = ~u_dut.u_timer.copy1_reg[b];
        default: u_dut.u_timer.copy2_reg[b] = ~u_dut.u_timer.copy2_reg[b];
      endcase
    end else if (u == NU + 2) begin
      case (c)
        0: u_dut.u_flag.copy0_reg = ~u_dut.u_flag.copy0_reg;
        1: u_dut.u_flag.copy1_reg = ~u_dut.u_flag.copy1_reg;
        default: u_dut.u_flag.copy2_reg = ~u_dut.u_flag.copy2_reg;
      endcase
    end else begin
      b = $urandom % 18;
      case (u)
        0:
        u_dut.g_watch[0].u_watch.u_state.copy0_reg[b] = ~u_dut.g_watch[0].u_watch.u_state.copy0_reg[b];
        1:
        u_dut.g_watch[1].u_watch.u_state.copy1_reg[b] = ~u_dut.g_watch[1].u_watch.u_state.copy1_reg[b];
        2:
        u_dut.g_watch[2].u_watch.u_state.copy2_reg[b] = ~u_dut.g_watch[2].u_watch.u_state.copy2_reg[b];
        3:
        u_dut.g_watch[3].u_watch.u_state.copy0_reg[b] = ~u_dut.g_watch[3].u_watch.u_state.copy0_reg[b];
        4:
        u_dut.g_watch[4].u_watch.u_state.copy1_reg[b] = ~u_dut.g_watch[4].u_watch.u_state.copy1_reg[b];
        5:
        u_dut.g_watch[5].u_watch.u_state.copy2_reg[b] = ~u_dut.g_watch[5].u_watch.u_state.copy2_reg[b];
        6:
        u_dut.g_watch[6].u_watch.u_state.copy0_reg[b] = ~u_dut.g_watch[6].u_watch.u_state.copy0_reg[b];
        7:
        u_dut.g_watch[7].u_watch.u_state.copy1_reg[b] = ~u_dut.g_watch[7].u_watch.u_state.copy1_reg[b];
        8:
        u_dut.g_watch[8].u_watch.u_state.copy2_reg[b] = ~u_dut.g_watch[8].u_watch.u_state.copy2_reg[b];
        9:
        u_dut.g_watch[9].u_watch.u_state.copy0_reg[b] = ~u_dut.g_watch[9].u_watch.u_state.copy0_reg[b];
        default:
        u_dut.g_watch[10].u_watch.u_state.copy1_reg[b] = ~u_dut.g_watch[10].u_watch.u_state.copy1_reg[b];
      endcase
    end
    upsets_done++;
  endtask

  // Silence unit u until its local reset starts, then let it beat again through the settle
  task automatic force_reset(int u);
    silent[u] = 1;
    while (!unit_rst[u]) step();
    $display("  unit %0d reset at timer %0d", u, m_timer);
    silent[u] = 0;
    run(RESET_CYCLES + SETTLE_CYCLES + 2);
  endtask

  task automatic run_to_timer(int value);
    while (m_timer != value) step();
  endtask

  // Flip one or two new bits of the stored code of log entry k from the head
  task automatic flip_entry(int k, int flips);
    int index;
    int b0;
    int b1;
    index = (m_rd + k) % DEPTH;
    b0 = $urandom % $bits(u_dut.u_log.mem[0]);
    b1 = (b0 + 1 + ($urandom % ($bits(u_dut.u_log.mem[0]) - 1))) % $bits(u_dut.u_log.mem[0]);
    u_dut.u_log.mem[index][b0] = ~u_dut.u_log.mem[index][b0];
    if (flips > 1) u_dut.u_log.mem[index][b1] = ~u_dut.u_log.mem[index][b1];
    m_flips[index] = m_flips[index] + flips;
  endtask

  // Flip one given bit of the stored code of log entry k from the head
  task automatic flip_bit(int k, int position);
    int index;
    index = (m_rd + k) % DEPTH;
    u_dut.u_log.mem[index][position] = ~u_dut.u_log.mem[index][position];
    m_flips[index] = m_flips[index] + 1;
  endtask

  // Timeout changes of a silent unit: old value, new value, and the cycle after the
  // last beat from which the new value is held
  typedef struct {
    int old_timeout;
    int new_timeout;
    int delay;
  } change_t;

  localparam int CHANGE_UNIT = 6;
  change_t changes[$];

  // Queue one timeout change
  task automatic add_change(int old_timeout, int new_timeout, int delay);
    change_t change;
    change.old_timeout = old_timeout;
    change.new_timeout = new_timeout;
    change.delay = delay;
    changes.push_back(change);
  endtask

  task automatic load_changes();
    // Raise around the old timeout
    add_change(64, 300, 62);
    add_change(64, 300, 63);
    add_change(64, 300, 64);
    add_change(64, 300, 65);
    add_change(64, 300, 66);
    add_change(64, 4096, 64);
    add_change(64, 65, 63);
    add_change(64, 65, 64);
    add_change(64, 65, 65);

    // Lower around the new timeout
    add_change(300, 64, 62);
    add_change(300, 64, 63);
    add_change(300, 64, 64);
    add_change(300, 64, 65);
    add_change(300, 64, 66);
    add_change(300, 64, 90);
    add_change(4096, 64, 90);
    add_change(65, 64, 63);
    add_change(65, 64, 64);
    add_change(65, 64, 65);

    // Lower to 2
    add_change(64, 2, 1);
    add_change(64, 2, 2);
    add_change(64, 2, 3);

    // Lower to 1 and 0
    add_change(64, 1, 0);
    add_change(64, 1, 1);
    add_change(64, 1, 2);
    add_change(64, 1, 63);
    add_change(64, 1, 64);
    add_change(64, 1, 65);
    add_change(64, 0, 0);
    add_change(64, 0, 1);
    add_change(64, 0, 2);
    add_change(64, 0, 63);
    add_change(64, 0, 64);
    add_change(64, 0, 65);

    // Raise from 0 and 1
    add_change(0, 64, 0);
    add_change(0, 64, 1);
    add_change(0, 64, 2);
    add_change(1, 64, 0);
    add_change(1, 64, 1);
    add_change(1, 64, 2);
    add_change(0, 2, 1);
    add_change(1, 2, 1);
    add_change(0, 1, 1);
    add_change(1, 0, 1);
  endtask

  // Return the timeout cycle after a last beat in cycle b: the first later cycle whose
  // silent count reaches the timeout held in that cycle. A timeout of 0 acts as 1,
  // because the beat cycle itself never times out.
  function automatic longint timeout_cycle(longint b, longint c, int old_timeout, int new_timeout);
    longint m;
    int held;
    m = b;
    do begin
      m++;
      held = (m >= c) ? new_timeout : old_timeout;
    end while (m - b < longint'(held));
    return m;
  endfunction

  // Silence the change unit after a beat, change its timeout, and check every cycle
  // up to the restart against the rule
  task automatic timeout_change_case(change_t change);
    longint beat;
    longint held_from;
    longint due;
    longint settle_end;
    longint tag;
    longint seen;
    int errors_before;
    int resets_before;
    bit expect_timeout;
    bit expect_rst;
    bit expect_settle;
    string name;
    name = $sformatf(
        "timeout %0d to %0d from silent cycle %0d",
        change.old_timeout,
        change.new_timeout,
        change.delay
    );

    // Beat every cycle under the old timeout
    silent[CHANGE_UNIT] = 0;
    beat_period[CHANGE_UNIT] = 1;
    cfg_timeout[16*CHANGE_UNIT+:16] = 16'(change.old_timeout);
    run(8);
    if (fault_valid) fail($sformatf("%s: log not empty at the start", name));
    resets_before = int'(reset_count);
    errors_before = errors;
    seen = -1;

    // Beat for the last time in the next cycle
    beat = cycle + 1;
    held_from = beat + longint'(change.delay);
    timeout_change_unit = CHANGE_UNIT;
    timeout_change_value = change.new_timeout;
    timeout_change_at = held_from;
    step();
    silent[CHANGE_UNIT] = 1;
    if (last_beat[CHANGE_UNIT] != beat)
      fail($sformatf("%s: no last beat in cycle %0d", name, beat));
    due = timeout_cycle(beat, held_from, change.old_timeout, change.new_timeout);
    settle_end = due + longint'(RESET_CYCLES + SETTLE_CYCLES);

    // Check the timeout, the local reset and the settle up to the restart
    while (cycle <= settle_end) begin
      step();
      expect_timeout = cycle == due;
      expect_rst = cycle > due && cycle <= due + longint'(RESET_CYCLES);
      expect_settle = cycle > due && cycle <= settle_end;
      if (u_dut.timeout[CHANGE_UNIT] && seen < 0) seen = cycle;
      if (u_dut.timeout[CHANGE_UNIT] !== expect_timeout)
        fail($sformatf(
             "%s: timeout_o %b in silent cycle %0d, expected the timeout in %0d",
             name,
             u_dut.timeout[CHANGE_UNIT],
             cycle - beat,
             due - beat
             ));
      if (unit_rst[CHANGE_UNIT] !== expect_rst)
        fail($sformatf(
             "%s: unit_rst %b in silent cycle %0d, expected from %0d for 16",
             name,
             unit_rst[CHANGE_UNIT],
             cycle - beat,
             due + 1 - beat
             ));
      if (unit_settle[CHANGE_UNIT] !== expect_settle)
        fail($sformatf(
             "%s: unit_settle %b in silent cycle %0d", name, unit_settle[CHANGE_UNIT], cycle - beat
             ));

      // Expect the WATCHDOG entry with the time tag of the first reset cycle
      if (cycle == due + 2) begin
        tag = 48'h0ABC_0000_0000 + (due + 1) * 7;
        if (int'(fault_level) != 1 || int'(fault_unit) != CHANGE_UNIT || int'(fault_cause) != 1 ||
            fault_time !== 48'(tag))
          fail($sformatf(
               "%s: log level %0d head unit %0d cause %0d time %0h, expected unit %0d cause 1 time %0h",
               name,
               fault_level,
               fault_unit,
               fault_cause,
               fault_time,
               CHANGE_UNIT,
               tag
               ));
      end

      // Beat again inside the settle, so that a small new timeout does not expire again
      if (cycle == due + longint'(RESET_CYCLES) + 64) silent[CHANGE_UNIT] = 0;
    end
    timeout_change_at = -1;

    if (int'(reset_count) != resets_before + 1)
      fail($sformatf("%s: reset_count %0d, expected %0d", name, reset_count, resets_before + 1));
    if (errors == errors_before)
      $display("  ok: %s, timeout in silent cycle %0d", name, due - beat);
    else
      $display(
          "  failed: %s, timeout expected in silent cycle %0d, seen in %0d",
          name,
          due - beat,
          seen < 0 ? -1 : seen - beat
      );

    // Pop the entry
    pop_permille = 1000;
    run(2);
    pop_permille = 0;
    run(1);
  endtask

  int seed;
  string test_name;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tk_fault_mgr";
    void'($urandom(seed));
    $display("tk_fault_mgr: seed %0d", seed);
    errors = 0;
    cycle = 0;
    total_cycles = 0;
    pop_permille = 0;
    fault_permille = 0;
    for (int u = 0; u < NU; u++) begin
      beat_period[u] = 1 + ($urandom % 64);
      silent[u] = 0;
      last_beat[u] = 0;
      cfg_timeout[16*u+:16] = 16'(200 + 10 * u);
    end
    cfg_limit  = 4'd3;
    cfg_window = 24'd100000;
    irq_enable = 1'b1;
    model_reset();

    // Reset from random state
    rst_n = 1'b0;
    run(6);
    rst_n = 1'b1;

    if (test_name == "fault_wd_change") begin
      $display("WD_TIMEOUT changes of silent unit %0d around its timeout", CHANGE_UNIT);
      cfg_limit = 4'd0;
      run(300);
      load_changes();
      foreach (changes[k]) timeout_change_case(changes[k]);
    end else begin
      $display("phase 1: every unit beats, nothing is reset");
      run(2000);
      if (unit_settle != '0 || fault_valid) fail("a live unit was reset");

      $display("phase 2: unit 3 stops beating");
      begin
        longint stop_cycle;
        longint rst_start;
        int rst_len;
        int settle_len;
        silent[3] = 1;
        run(1);
        stop_cycle = last_beat[3];
        rst_start = -1;
        rst_len = 0;
        settle_len = 0;
        for (int k = 0; k < 700; k++) begin
          step();
          if (unit_rst[3] && rst_start < 0) rst_start = cycle;
          if (unit_rst[3]) rst_len++;
          if (unit_settle[3]) settle_len++;
          if (k == 400) silent[3] = 0;
          if ((unit_settle & ~(11'b1 << 3)) != '0) fail("another unit was reset");
        end
        $display("  last beat %0d, reset from %0d for %0d cycles, settle %0d cycles", stop_cycle,
                 rst_start, rst_len, settle_len);
        if (rst_start != stop_cycle + longint'(timeout_of(3)) + 1)
          fail("local reset started at the wrong cycle");
        if (rst_len != RESET_CYCLES) fail("local reset is not 16 cycles");
        if (settle_len != RESET_CYCLES + SETTLE_CYCLES) fail("settle does not cover reset plus 128");
        if (fault_level != 1 || fault_unit != 3 || fault_cause != 1)
          fail("expected exactly one WATCHDOG entry of unit 3");
        if (reset_count != 1) fail("reset_count is not 1");
        if (!fault_irq) fail("fault_irq_o low with an entry and IRQ_EN set");
        pop_permille = 1000;
        run(2);
        pop_permille = 0;
        if (fault_valid || fault_irq) fail("log not empty after the pop");
      end

      $display("phase 3: unit 5 stays silent, the third reset of the period requests safe mode");
      begin
        int requests;
        int resets_at_request;
        requests  = 0;
        silent[5] = 1;
        for (int k = 0; k < 4 * (timeout_of(5) + 145) && requests == 0; k++) begin
          step();
          if (safe_request) begin
            requests++;
            resets_at_request = int'(reset_count);
          end
        end
        silent[5] = 0;
        $display("  safe request after %0d resets in the window period", resets_at_request);
        if (requests != 1 || resets_at_request != 3)
          fail("safe mode not requested at the third reset");
        run(300);
        pop_permille = 1000;
        run(10);
        pop_permille = 0;
      end

      $display("phase 4: configuration faults and safe-mode entry");
      begin
        cfg_ecc_fault = 1'b1;
        @(posedge clk);
        model_step();
        cycle++;
        total_cycles++;
        @(negedge clk);
        time_tag = 48'h0ABC_0000_0000 + 48'(cycle * 7);
        cfg_ecc_fault = 1'b0;
        drive_heartbeats();
        #1;
        check_outputs();
        if (!safe_request) fail("no safe request after CFG_ECC");
        safe_mode = 1'b1;
        run(5);
        safe_mode = 1'b0;
        run(5);
        if (fault_level != 2) fail("expected CFG_ECC and SAFE_MODE entries");
        pop_permille = 1000;
        run(4);
        pop_permille = 0;
      end

      $display("phase 4b: every source raised in one cycle is logged in the fixed order");
      begin
        int order_unit[N_SRC];
        int order_cause[N_SRC];
        int saved_period[NU];
        longint silent_from;
        // Units 0 to 10 time out, then CFG_ECC, CFG_CRC, layer 1 and 2 weights, FLIGHT_ECC, SAFE_MODE
        for (int u = 0; u < NU; u++) begin
          order_unit[u]  = u;
          order_cause[u] = 1;
        end
        order_unit[NU] = 8;
        order_cause[NU] = 2;
        order_unit[NU+1] = 8;
        order_cause[NU+1] = 3;
        order_unit[NU+2] = 5;
        order_cause[NU+2] = 4;
        order_unit[NU+3] = 6;
        order_cause[NU+3] = 4;
        order_unit[NU+4] = 7;
        order_cause[NU+4] = 6;
        order_unit[NU+5] = 15;
        order_cause[NU+5] = 5;
        safe_mode = 1'b0;
        for (int u = 0; u < NU; u++) begin
          saved_period[u] = beat_period[u];
          beat_period[u] = 1;
          cfg_timeout[16*u+:16] = 16'd300;
        end
        run(400);
        silent_from = cycle + 1;
        for (int u = 0; u < NU; u++) silent[u] = 1;
        all_faults_at = silent_from - 1 + 300;
        run(320);
        for (int u = 0; u < NU; u++) silent[u] = 0;
        $display("  %0d entries after raising every source at cycle %0d", fault_level, all_faults_at);
        if (int'(fault_level) != N_SRC) fail($sformatf("expected %0d entries", N_SRC));
        // A pop drawn in one step acts at the end of the next cycle
        pop_permille = 1000;
        step();
        for (int k = 0; k < N_SRC; k++) begin
          if (int'(fault_unit) != order_unit[k] || int'(fault_cause) != order_cause[k])
            fail($sformatf("entry %0d is unit %0d cause %0d, expected unit %0d cause %0d", k,
                           fault_unit, fault_cause, order_unit[k], order_cause[k]));
          step();
        end
        pop_permille = 0;
        safe_mode = 1'b0;
        all_faults_at = -1;
        for (int u = 0; u < NU; u++) begin
          beat_period[u] = saved_period[u];
          cfg_timeout[16*u+:16] = 16'(200 + 10 * u);
        end
        run(400);
        pop_permille = 1000;
        run(40);
        pop_permille = 0;
      end

      $display("phase 5: fill the log, overflow, push and pop on a full log");
      fault_permille = 300;
      run(150);
      $display("  log holds %0d, dropped %0d", fault_level, fault_overflow);
      if (int'(fault_level) != DEPTH || fault_overflow == 0) fail("log did not fill and overflow");
      // Pop at about the push rate, so pushes and pops meet on a full log
      pop_permille = 350;
      run(300);
      pop_permille   = 0;
      fault_permille = 0;
      run(20);
      pop_permille = 1000;
      run(40);

      $display("phase 6: random silences, faults, pops, window periods and upsets");
      cfg_window = 24'd1500;
      cfg_limit = 4'd2;
      pop_permille = 200;
      fault_permille = 5;
      for (int k = 0; k < 200; k++) begin
        if (($urandom % 4) == 0) silent[$urandom%NU] = 1;
        for (int u = 0; u < NU; u++) if (silent[u] && ($urandom % 3) == 0) silent[u] = 0;
        if (($urandom % 8) == 0) irq_enable = ~irq_enable;
        if (($urandom % 10) == 0) safe_mode = ~safe_mode;
        if (($urandom % 20) == 0) cfg_limit = 4'($urandom % 5);
        if (($urandom % 2) == 0) upset();
        run(100 + ($urandom % 400));
      end

      if (mismatch_edges != upsets_done)
        fail($sformatf("%0d mismatch pulses for %0d upsets", mismatch_edges, upsets_done));
      else $display("  ok: one mismatch pulse for each of %0d upsets", upsets_done);

      $display("phase 6b: a lowered WD_WINDOW ends the period between two resets");
      pop_permille = 1000;
      fault_permille = 0;
      irq_enable = 1'b1;
      safe_mode = 1'b0;
      cfg_limit = 4'd0;
      for (int u = 0; u < NU; u++) silent[u] = 0;
      run(400);
      cfg_window = 24'd3000;
      run_to_timer(0);
      cfg_limit = 4'd2;
      begin
        bit request_seen;
        request_seen = 0;
        force_reset(2);
        run_to_timer(1500);
        cfg_window = 24'd1000;
        step();
        if (m_timer != 0) fail($sformatf("model timer %0d after the lowered window", m_timer));
        for (int k = 0; k < 300; k++) begin
          step();
          if (safe_request) request_seen = 1;
        end
        force_reset(4);
        run(5);
        if (safe_request || request_seen || m_request) fail("safe request across a shortened period");
        else $display("  ok: resets on both sides of the new boundary, no safe request");

        $display("phase 6c: a raised WD_WINDOW lengthens the period around two resets");
        run_to_timer(0);
        request_seen = 0;
        force_reset(2);
        run_to_timer(800);
        cfg_window = 24'd4000;
        run_to_timer(1200);
        silent[4] = 1;
        while (!unit_rst[4]) begin
          step();
          if (safe_request) request_seen = 1;
        end
        silent[4] = 0;
        for (int k = 0; k < 20; k++) begin
          step();
          if (safe_request) request_seen = 1;
        end
        if (!request_seen) fail("no safe request from two resets in a lengthened period");
        else $display("  ok: two resets in the lengthened period request safe mode");
        run(RESET_CYCLES + SETTLE_CYCLES + 2);
      end

      $display("phase 6e: window timer across its chunk boundaries and windows changed in mid-period");
      cfg_limit = 4'd0;
      begin
        int starts_seen;
        int windows[6] = '{257, 256, 255, 2, 1, 0};
        foreach (windows[k]) begin
          cfg_window = 24'(windows[k]);
          starts_seen = 0;
          for (int n = 0; n < 600; n++) begin
            step();
            if (u_dut.period_start) starts_seen++;
          end
          $display("  window %0d: %0d period starts in 600 cycles", windows[k], starts_seen);
        end
        cfg_window = 24'd65537;
        run_to_timer(0);
        run_to_timer(65530);
        cfg_window = 24'd65531;
        step();
        if (m_timer != 0) fail("a window lowered to the timer plus one did not end the period");
        cfg_window = 24'd70000;
        run_to_timer(65540);
        cfg_window = 24'd65542;
        run_to_timer(0);
        cfg_window = 24'd65537;
        run_to_timer(65536);
        run_to_timer(0);
        $display("  ok: periods of 65,531, 65,542 and 65,537 cycles");
      end

      $display("phase 6d: upsets of stored log entries");
      cfg_limit = 4'd0;
      pop_permille = 0;
      fault_permille = 20;
      run(200);
      fault_permille = 0;
      run(20);
      if (m_log.size() < 4) fail($sformatf("only %0d log entries for the upset case", m_log.size()));
      begin
        int edges_before;
        edges_before = mismatch_edges;
        flip_entry(0, 1);
        run(3);
        if (fault_uncorr) fail("a single flip made the head uncorrectable");
        flip_entry(2, 2);
        pop_permille = 1000;
        run(1);
        pop_permille = 0;
        run(3);
        pop_permille = 1000;
        run(1);
        pop_permille = 0;
        run(3);
        if (!fault_uncorr) fail("a double flip was not reported at the head");
        else $display("  ok: corrected head read exactly, uncorrectable entry reported");
        pop_permille = 1000;
        run(1);
        pop_permille = 0;
        run(3);
        if (mismatch_edges != edges_before)
          fail($sformatf("%0d mismatch pulses for two corrupted entries, which count nowhere",
                         mismatch_edges - edges_before));
        pop_permille = 1000;
        run(60);
      end

      $display("phase 6f: two upsets in one log entry, more than one walk apart");
      pop_permille = 0;
      fault_permille = 20;
      run(100);
      fault_permille = 0;
      run(20);
      if (m_log.size() < 3) fail($sformatf("only %0d log entries for the walk case", m_log.size()));
      begin
        int scrubs_before;
        scrubs_before = scrubs_seen;
        flip_bit(1, 2);
        run(2 * DEPTH + 3);
        flip_bit(1, 50);
        run(2 * DEPTH + 3);
        if (scrubs_seen - scrubs_before != 2)
          fail($sformatf("%0d write-backs for two spaced upsets, expected 2",
                         scrubs_seen - scrubs_before));
        pop_permille = 1000;
        run(1);
        pop_permille = 0;
        run(2);
        if (fault_uncorr || int'(fault_unit) != m_log[0].unit || int'(fault_cause) != m_log[0].cause ||
            fault_time !== 48'(m_log[0].tag))
          fail("the entry hit twice, a walk apart, does not read as logged");
        else $display("  ok: entry hit twice, %0d cycles apart, reads as logged", 2 * DEPTH + 3);
        pop_permille = 1000;
        run(60);
        pop_permille = 0;
      end

      $display("phase 7: global reset in mid-traffic");
      rst_n = 1'b0;
      run(5);
      rst_n = 1'b1;
      cycle = 0;
      run(3000);

      $display("checked %0d popped entries, %0d upsets, %0d resets in the last run, %0d cycles",
               entries_checked, upsets_done, reset_count, total_cycles);
      $display("log walk: %0d write-backs seen, model %0d", scrubs_seen, m_scrubs);
      if (scrubs_seen != m_scrubs || m_scrubs < 2) fail("log write-backs disagree with the model");
      if (entries_checked < 100) fail("too few log entries checked");
    end

    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
