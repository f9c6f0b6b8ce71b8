// Counters and time tag unit testbench

`timescale 1ns / 1ps
`include "tk_defs.vh"

module tb_counters;

  localparam N_ENG = 16;
  localparam MAX_CYCLES = 500000;
  localparam LRST_GAP_MAX = 350;
  localparam CFG_DELAY = 3;
  localparam START_AFTER = 3000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  reg pps = 1'b0;
  reg [31:0] mission_time = 32'h0;
  reg mission_time_valid = 1'b0;
  reg [26:0] cfg_nominal = 27'd1000;
  reg [23:0] cfg_tolerance = 24'd20;
  reg [N_ENG*16-1:0] cfg_prescale = '0;
  reg cycle_dead = 1'b0;
  reg decide_stb = 1'b0;
  reg [2:0] decide_class = 3'd0;
  reg [N_ENG-1:0] eng_fired = '0;
  reg [N_ENG-1:0] eng_passed = '0;
  reg [N_ENG-1:0] presc_step = '0;
  reg [8:0] spike_drop = 9'd0;
  reg snapshot = 1'b0;

  wire [15:0] timebase;
  wire [47:0] time_tag;
  wire flywheel;
  wire [31:0] event_number;
  wire [N_ENG-1:0] presc_pass;
  wire [47:0] snap_elapsed;
  wire [47:0] snap_live;
  wire [47:0] snap_dead;
  wire [47:0] snap_time;
  wire [5*32-1:0] class_counts;
  wire [N_ENG*32-1:0] fired_counts;
  wire [N_ENG*32-1:0] passed_counts;
  wire [N_ENG*16-1:0] presc_counts;
  wire [31:0] spike_overflow_count;
  wire [15:0] pps_early_count;
  wire [15:0] pps_step_count;
  wire [31:0] tmr_mismatch_count;
  wire heartbeat;
  wire tmr_mismatch;

  always #5 clk = ~clk;

  tk_counters #(
      .N_ENG(N_ENG)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .local_rst_i           (local_rst),
      .pps_i                 (pps),
      .mission_time_i        (mission_time),
      .mission_time_valid_i  (mission_time_valid),
      .cfg_time_nominal_i    (cfg_nominal),
      .cfg_time_tolerance_i  (cfg_tolerance),
      .cfg_prescale_i        (cfg_prescale),
      .cycle_dead_i          (cycle_dead),
      .decide_stb_i          (decide_stb),
      .decide_class_i        (decide_class),
      .eng_fired_i           (eng_fired),
      .eng_passed_i          (eng_passed),
      .presc_step_i          (presc_step),
      .spike_drop_i          (spike_drop),
      .snapshot_i            (snapshot),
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

  // Seeded generator
  longint unsigned rng = 64'h1234_5678_9ABC_DEF1;
  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31:0];
  endfunction
  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction
  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  // Model state
  int cycle;
  int errors = 0;
  int tag_errors = 0;
  int error_lines = 20;
  string test_name;
  longint unsigned m_elapsed, m_live, m_dead, m_counted;
  longint unsigned m_snap_elapsed, m_snap_live, m_snap_dead, m_snap_time;
  longint unsigned m_late_elapsed, m_late_live, m_late_dead;
  bit m_started, m_late_valid;
  int unsigned m_event, m_spike;
  int unsigned m_class[5];
  int unsigned m_fired[N_ENG];
  int unsigned m_passed[N_ENG];
  int unsigned m_presc[N_ENG];
  int unsigned m_early, m_step, m_mismatch;
  bit pps_h[MAX_CYCLES];
  longint unsigned nominal_h[MAX_CYCLES];
  longint unsigned tolerance_h[MAX_CYCLES];
  bit upset_h[MAX_CYCLES];
  int last_decide = -10;
  int upsets = 0;

  // Upsets of the flag that TMR_MISMATCH counts, alone and in the cycle after a real one
  bit seen_next = 1'b0;
  int seen_set = 0;
  int seen_cleared = 0;

  // Nominal and tolerance changes planned for a cycle
  int limit_change_at = -1;
  int unsigned limit_nominal;
  int unsigned limit_tolerance;
  int limit_changes = 0;
  int tolerance_lag = 1;
  int above_nominal = 0;

  // Last edge of the time tag model, with the limits and count it was judged on
  int edge_at = -1;
  longint unsigned edge_nominal, edge_tolerance, edge_count, edge_spacing;
  bit edge_flywheel, edge_taken;
  int split_runs = 0;

  // Last flywheel start from lock in the model
  int fly_start_at = -1;
  longint unsigned fly_start_cyc;
  int start_runs = 0;
  int start_checked = 0;

  // Time tag model
  longint unsigned t_cyc, t_sec;
  bit t_fly;
  bit t_pend_valid;
  int unsigned t_pend;
  int t_last_edge;
  int edges = 0;
  int restarts = 0;
  int reacquires = 0;
  int reacq_kind[3];
  bit mtime_on = 1'b1;
  int max_fly = 0;
  int fly_cycles = 0;

  // Local resets and the stuck spacing
  bit lrst_h[MAX_CYCLES];
  int lrst_left = 0;
  int lrst_permille = 0;
  int lrst_quiet = 0;
  int local_resets = 0;
  bit stuck = 1'b0;
  int stuck_at = -1;
  int stuck_from = 0;
  int beat_low_cycles = 0;
  int stuck_recoveries = 0;
  int stuck_in_flywheel = 0;
  int beat_check_from = 2;
  int reset_edges = 0;

  // PPS plan
  int next_pps;
  int pps_high_left = 0;
  int pps_period;
  int pps_mode;
  int next_early = -1;
  int early_permille = 500;

  task automatic fail(input string msg);
    errors++;
    if (errors < error_lines) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  task automatic check(input longint unsigned got, input longint unsigned exp, input string what);
    if (got != exp) fail($sformatf("%s is %0d, expected %0d", what, got, exp));
  endtask

  // Advance the time tag model from cycle n to n + 1
  task automatic time_model(input int n);
    bit e;
    longint unsigned c;
    longint unsigned nominal;
    longint unsigned tolerance;
    bit restart;
    longint unsigned shortest;
    // Use the limits driven three cycles before, and the reset limits before that
    nominal = n >= CFG_DELAY ? nominal_h[n-CFG_DELAY] : 64'(`TK_DEF_TIME_NOMINAL);
    tolerance = n >= CFG_DELAY ? tolerance_h[n-CFG_DELAY] : 64'(`TK_DEF_TIME_TOLERANCE);
    if (t_fly && t_cyc >= nominal) above_nominal++;

    // A nominal at or below the tolerance leaves no shortest period
    shortest = nominal > tolerance ? nominal - tolerance : 0;
    e = n >= 3 && pps_h[n-2] && !pps_h[n-3];
    c = t_cyc + 1;
    restart = 1'b0;
    if (e) begin
      edges++;
      edge_flywheel = t_fly;
      edge_spacing  = t_fly && t_last_edge >= 0 ? 64'(n - t_last_edge) : 64'd0;
    end
    if (!t_fly) begin
      if (e && c >= shortest) begin
        restart = 1'b1;
        restarts++;
        t_cyc = 0;
        t_sec = t_pend_valid ? t_pend : t_sec + 1;
      end else if (e) begin
        m_early = (m_early + 1) & 16'hFFFF;
        t_cyc   = c;
      end else if (c > nominal + tolerance) begin
        t_fly = 1'b1;
        t_last_edge = -1;
        t_cyc = c - nominal;
        t_sec = t_sec + 1;
        fly_start_at = n;
        fly_start_cyc = t_cyc;
      end else begin
        t_cyc = c;
      end
    end else begin
      longint unsigned spacing;
      bit measured;
      fly_cycles++;
      spacing  = n - t_last_edge;
      // The spacing is not measured in a local reset or while it is stuck
      measured = !lrst_h[n] && !stuck;
      if (e && !measured) reset_edges++;
      if (e && measured && t_last_edge >= 0 && spacing >= shortest && spacing <= nominal + tolerance) begin
        restart = 1'b1;
        reacquires++;
        m_step = (m_step + 1) & 16'hFFFF;
        t_fly  = 1'b0;
        if (t_pend_valid) begin
          t_sec = t_pend;
          reacq_kind[0]++;
        end else if (c >= nominal / 2) begin
          t_sec = t_sec + 1;
          reacq_kind[1]++;
        end else begin
          reacq_kind[2]++;
        end
        t_cyc = 0;
      end else begin
        if (e && measured) t_last_edge = n;
        if (c >= nominal) begin
          t_cyc = 0;
          t_sec = t_sec + 1;
        end else begin
          t_cyc = c;
        end
      end
    end
    if (lrst_h[n]) t_last_edge = -1;
    t_sec &= 64'h1F_FFFF;
    if (e) begin
      edge_at = n;
      edge_nominal = nominal;
      edge_tolerance = tolerance;
      edge_count = c;
      edge_taken = restart;
    end
    if (mission_time_valid) begin
      t_pend_valid = 1'b1;
      t_pend = mission_time[20:0];
    end else if (restart) begin
      t_pend_valid = 1'b0;
    end
  endtask

  // Flip one bit of one copy of a triplet
  task automatic inject_upset();
    int which;
    int bitpos;
    which = below(10);
    upsets++;
    case (which)
      0: begin
        bitpos = below(48);
        if (bitpos < 16)
          dut.u_elapsed.u_count.copy0_reg[bitpos] = ~dut.u_elapsed.u_count.copy0_reg[bitpos];
        else
          dut.u_counted.u_count.copy1_reg[bitpos] = ~dut.u_counted.u_count.copy1_reg[bitpos];
      end
      1: begin
        bitpos = below(48);
        dut.u_live.u_count.copy1_reg[bitpos] = ~dut.u_live.u_count.copy1_reg[bitpos];
      end
      2: begin
        bitpos = below(48);
        dut.u_dead.u_count.copy2_reg[bitpos] = ~dut.u_dead.u_count.copy2_reg[bitpos];
      end
      3: begin
        bitpos = below(32);
        dut.u_event_number.u_count.copy0_reg[bitpos] = ~dut.u_event_number.u_count.copy0_reg[bitpos];
      end
      4: begin
        bitpos = below(32);
        dut.g_class[2].u_class.u_count.copy1_reg[bitpos] = ~dut.g_class[2].u_class.u_count.copy1_reg[bitpos];
      end
      5: begin
        bitpos = below(16);
        dut.g_engine[5].u_prescale.copy2_reg[bitpos] = ~dut.g_engine[5].u_prescale.copy2_reg[bitpos];
      end
      6: begin
        bitpos = below(48);
        dut.u_timetag.u_tag.copy0_reg[bitpos] = ~dut.u_timetag.u_tag.copy0_reg[bitpos];
      end
      7: begin
        bitpos = below(53);
        dut.u_timetag.u_control.copy1_reg[bitpos] = ~dut.u_timetag.u_control.copy1_reg[bitpos];
      end
      8: begin
        bitpos = below(194);
        if (bitpos < 144) dut.u_snapshot.copy2_reg[bitpos] = ~dut.u_snapshot.copy2_reg[bitpos];
        else if (bitpos < 192)
          dut.u_snap_time.copy0_reg[bitpos-144] = ~dut.u_snap_time.copy0_reg[bitpos-144];
        else if (bitpos == 192) dut.u_snapshot_late.copy1_reg = ~dut.u_snapshot_late.copy1_reg;
        else dut.u_started.copy2_reg = ~dut.u_started.copy2_reg;
      end
      default: begin
        bitpos = below(32);
        dut.u_tmr_mismatch.u_count.copy0_reg[bitpos] = ~dut.u_tmr_mismatch.u_count.copy0_reg[bitpos];
      end
    endcase
  endtask

  // Flip one copy of the flag that TMR_MISMATCH counts
  task automatic flip_mismatch_seen();
    int copy;
    bit old_value;
    copy = below(3);
    case (copy)
      0: old_value = dut.u_mismatch_seen.copy0_reg;
      1: old_value = dut.u_mismatch_seen.copy1_reg;
      default: old_value = dut.u_mismatch_seen.copy2_reg;
    endcase
    case (copy)
      0: dut.u_mismatch_seen.copy0_reg = ~old_value;
      1: dut.u_mismatch_seen.copy1_reg = ~old_value;
      default: dut.u_mismatch_seen.copy2_reg = ~old_value;
    endcase
    if (old_value) seen_cleared++;
    else seen_set++;
    upsets++;
  endtask

  // Load every copy of the counters close to their wrap
  task automatic preload_near_wrap();
    longint unsigned e48;
    e48 = 48'hFFFF_FFFF_F000 + m_elapsed;
    dut.u_elapsed.u_count.copy0_reg = e48[15:0];
    dut.u_elapsed.u_count.copy1_reg = e48[15:0];
    dut.u_elapsed.u_count.copy2_reg = e48[15:0];
    dut.u_live.u_count.copy0_reg = 48'hFFFF_FFFF_F000 + m_live;
    dut.u_live.u_count.copy1_reg = 48'hFFFF_FFFF_F000 + m_live;
    dut.u_live.u_count.copy2_reg = 48'hFFFF_FFFF_F000 + m_live;
    dut.u_counted.u_count.copy0_reg = 48'hFFFF_FFFF_F000 + m_counted;
    dut.u_counted.u_count.copy1_reg = 48'hFFFF_FFFF_F000 + m_counted;
    dut.u_counted.u_count.copy2_reg = 48'hFFFF_FFFF_F000 + m_counted;
    dut.u_event_number.u_count.copy0_reg = 32'hFFFF_FFF0;
    dut.u_event_number.u_count.copy1_reg = 32'hFFFF_FFF0;
    dut.u_event_number.u_count.copy2_reg = 32'hFFFF_FFF0;
    dut.u_spike_overflow.u_count.copy0_reg = 32'hFFFF_F000;
    dut.u_spike_overflow.u_count.copy1_reg = 32'hFFFF_F000;
    dut.u_spike_overflow.u_count.copy2_reg = 32'hFFFF_F000;
    m_elapsed = e48 & 48'hFFFF_FFFF_FFFF;
    m_live = (48'hFFFF_FFFF_F000 + m_live) & 48'hFFFF_FFFF_FFFF;
    m_counted = (48'hFFFF_FFFF_F000 + m_counted) & 48'hFFFF_FFFF_FFFF;
    m_event = 32'hFFFF_FFF0;
    m_spike = 32'hFFFF_F000;
  endtask

  // Drive PPS according to the plan of the current phase
  task automatic drive_pps(input int n);
    if (pps_high_left != 0) begin
      pps_high_left--;
      pps = pps_high_left != 0;
    end else begin
      pps = 1'b0;
    end
    if (n == next_pps) begin
      case (pps_mode)
        // Missing pulses
        2: ;
        default: begin
          pps = 1'b1;
          pps_high_left = 1 + below(20);
        end
      endcase
      next_pps = n + pps_period;
      // Early pulses between the regular ones
      if (pps_mode == 1 && chance(early_permille)) next_early = n + 100 + below(pps_period - 300);
    end
    if (n == next_early) begin
      pps = 1'b1;
      pps_high_left = 1 + below(5);
    end
  endtask

  task automatic step();
    int n;
    @(posedge clk);
    #1;
    if (cycle == 0) rst_n = 1'b1;
    n = cycle;
    if (n >= MAX_CYCLES - 4) begin
      $display("FAIL %s: cycle budget exceeded", test_name);
      $fatal(1);
    end

    // Random inputs of this cycle
    cycle_dead = chance(400);
    decide_stb = 1'b0;
    decide_class = 3'(below(8));
    eng_fired = N_ENG'(rnd());
    eng_passed = N_ENG'(rnd());
    presc_step = N_ENG'(rnd());
    if (n - last_decide >= 2 && chance(300)) begin
      decide_stb = 1'b1;
      decide_class = 3'(below(5));
      eng_fired = decide_class == `TK_CLASS_DEAD ? '0 : N_ENG'(rnd() & rnd());
      eng_passed = eng_fired & N_ENG'(rnd());
      presc_step = eng_fired;
      last_decide = n;
    end
    spike_drop = chance(100) ? 9'(below(300)) : 9'd0;
    snapshot = chance(5);
    mission_time_valid = mtime_on && chance(2);
    mission_time = rnd();
    if (chance(1)) begin
      for (int e = 0; e < N_ENG; e++) cfg_prescale[e*16+:16] = 16'(below(6));
    end
    drive_pps(n);
    pps_h[n] = pps;

    // Apply a planned limit change, by default the nominal one cycle ahead of the tolerance as a copy loads them
    if (limit_change_at >= 0 && n == limit_change_at) cfg_nominal = 27'(limit_nominal);
    if (limit_change_at >= 0 && n == limit_change_at + tolerance_lag) begin
      cfg_tolerance = 24'(limit_tolerance);
      limit_change_at = -1;
      limit_changes++;
    end
    nominal_h[n] = cfg_nominal;
    tolerance_h[n] = cfg_tolerance;
    if (test_name == "counters_upset" && n > 300) begin
      if (seen_next) begin
        flip_mismatch_seen();
        upset_h[n] = 1'b1;
        seen_next  = 1'b0;
      end else if (chance(40)) begin
        int kind;
        upset_h[n] = 1'b1;
        kind = below(6);
        case (kind)
          0: flip_mismatch_seen();
          1: begin
            inject_upset();
            flip_mismatch_seen();
          end
          2: begin
            inject_upset();
            seen_next = 1'b1;
          end
          default: inject_upset();
        endcase
      end
    end
    if (n == 200) preload_near_wrap();

    // Local resets of the unit, and a spacing that has seen an edge but reads zero.
    // A reset is forced after LRST_GAP_MAX quiet cycles, because the draw alone
    // can fall short of the reset count that the test asks for.
    if (lrst_left == 0 && !stuck &&
        (chance(lrst_permille) || (lrst_permille != 0 && lrst_quiet >= LRST_GAP_MAX)))
      lrst_left = 16;
    lrst_quiet = lrst_left != 0 ? 0 : lrst_quiet + 1;
    if (stuck && beat_low_cycles >= 500 && lrst_left == 0) begin
      $display("[%0d] beat low for %0d cycles, starting the local reset", n, beat_low_cycles);
      lrst_left = 16;
    end
    local_rst = lrst_left != 0;
    lrst_h[n] = local_rst;
    if (lrst_left == 16) local_resets++;
    if (lrst_left) lrst_left--;
    if (stuck_at >= 0 && n >= stuck_at && !local_rst) begin
      deposit_stuck_spacing();
      stuck = 1'b1;
      stuck_from = n;
      stuck_at = -1;
      beat_low_cycles = 0;
      if (t_fly) stuck_in_flywheel++;
      $display("[%0d] spacing seen with spacing 0 deposited, flywheel %0d", n, t_fly);
    end

    #1;

    // Beat every cycle in a legal state, never while the spacing is stuck
    if (stuck && n >= stuck_from + 1) begin
      if (heartbeat !== 1'b0) fail("heartbeat with a stuck spacing");
      else beat_low_cycles++;
    end else if (!stuck && n >= beat_check_from && heartbeat !== 1'b1) begin
      fail("heartbeat missing in a legal state");
    end

    // Compare every output with the model values of this cycle
    if (tmr_mismatch !== upset_h[n])
      fail($sformatf("tmr_mismatch %b, upset %b", tmr_mismatch, upset_h[n]));
    check(timebase, m_elapsed & 16'hFFFF, "timebase");
    check(dut.u_elapsed.count_o, m_elapsed & 16'hFFFF, "elapsed");
    check(dut.u_counted.count_o, m_counted, "counted");
    check(dut.u_live.count_o, m_live, "live");
    check(dut.u_dead.count_o, m_dead, "dead");
    if (((dut.u_live.count_o + dut.u_dead.count_o) & 48'hFFFF_FFFF_FFFF) != dut.u_counted.count_o)
      fail("live + dead differs from the cycles counted");
    check(event_number, m_event, "event number");
    for (int c = 0; c < 5; c++)
      check(class_counts[c*32+:32], m_class[c], $sformatf("class %0d", c));
    for (int e = 0; e < N_ENG; e++) begin
      check(fired_counts[e*32+:32], m_fired[e], $sformatf("fired %0d", e));
      check(passed_counts[e*32+:32], m_passed[e], $sformatf("passed %0d", e));
      check(presc_counts[e*16+:16], m_presc[e], $sformatf("prescale %0d", e));
      check(presc_pass[e], m_presc[e] == 0, $sformatf("prescale pass %0d", e));
    end
    check(spike_overflow_count, m_spike, "spike overflow");
    check(snap_elapsed, m_snap_elapsed, "snapshot elapsed");
    check(snap_live, m_snap_live, "snapshot live");
    check(snap_dead, m_snap_dead, "snapshot dead");
    check(snap_time, m_snap_time, "snapshot time");
    check(time_tag[47:27], t_sec[20:0], "time tag second");
    check(time_tag[26:0], t_cyc[26:0], "time tag cycle");
    if (time_tag != {t_sec[20:0], t_cyc[26:0]}) tag_errors++;
    check(flywheel, t_fly, "flywheel");
    check(pps_early_count, m_early, "early count");
    check(pps_step_count, m_step, "phase steps");
    check(tmr_mismatch_count, m_mismatch, "mismatch count");
    if (t_fly) max_fly++;

    // Model update at the end of the cycle. cycle_dead gives the state of the
    // cycle before, so LIVE and DEAD of this cycle are known now. The cycle
    // counts of a snapshot appear one cycle after its time tag.
    if (m_started) begin
      if (cycle_dead) m_dead = (m_dead + 1) & 48'hFFFF_FFFF_FFFF;
      else m_live = (m_live + 1) & 48'hFFFF_FFFF_FFFF;
      m_counted = (m_counted + 1) & 48'hFFFF_FFFF_FFFF;
    end
    if (m_late_valid) begin
      m_snap_elapsed = m_late_elapsed;
      m_snap_live = m_late_live;
      m_snap_dead = m_late_dead;
    end
    m_late_valid = snapshot;
    if (snapshot) begin
      m_late_elapsed = m_elapsed;
      m_late_live = m_live;
      m_late_dead = m_dead;
      m_snap_time = {t_sec[20:0], t_cyc[26:0]};
    end
    m_started = 1'b1;
    m_elapsed = (m_elapsed + 1) & 48'hFFFF_FFFF_FFFF;
    if (decide_stb) begin
      if (decide_class == `TK_CLASS_ACCEPTED) m_event++;
      m_class[decide_class]++;
      for (int e = 0; e < N_ENG; e++) begin
        if (eng_fired[e]) m_fired[e]++;
        if (eng_passed[e]) m_passed[e]++;
        if (presc_step[e]) m_presc[e] = m_presc[e] >= cfg_prescale[e*16+:16] ? 0 : m_presc[e] + 1;
      end
    end
    m_spike += spike_drop;
    if (n >= 1 && upset_h[n-1]) m_mismatch++;
    time_model(n);
    if (stuck && local_rst) begin
      stuck = 1'b0;
      stuck_recoveries++;
      beat_check_from = n + 2;
    end
    cycle++;
  endtask

  // Mark the spacing as having seen an edge while it reads zero, in every copy
  localparam SPACING_LSB = 21;
  localparam SPACING_W = 28;
  localparam SEEN_BIT = SPACING_LSB + SPACING_W + 1;

  task automatic deposit_stuck_spacing();
    logic [52:0] word;
    word = dut.u_timetag.u_control.copy0_reg;
    word[SEEN_BIT] = 1'b1;
    word[SPACING_LSB+:SPACING_W] = '0;
    dut.u_timetag.u_control.copy0_reg = word;
    dut.u_timetag.u_control.copy1_reg = word;
    dut.u_timetag.u_control.copy2_reg = word;
  endtask

  // Plan a nominal and tolerance change a number of cycles from now
  task automatic change_limits(input int after, input int unsigned nominal, input int unsigned tolerance);
    limit_change_at = cycle + after;
    limit_nominal   = nominal;
    limit_tolerance = tolerance;
    $display("[%0d] nominal %0d and tolerance %0d from cycle %0d", cycle, nominal, tolerance,
             limit_change_at);
  endtask

  task automatic run_pps(input int mode, input int period, input int cycles, input int first);
    pps_mode   = mode;
    pps_period = period;
    next_pps   = cycle + first;
    $display("[%0d] pps mode %0d period %0d for %0d cycles, time tag sec %0d cyc %0d flywheel %0d",
             cycle, mode, period, cycles, t_sec, t_cyc, t_fly);
    repeat (cycles) step();
  endtask

  // Send PPS at the given period until the time tag restarts or re-acquires, then stop it
  task automatic lock_on_pps(input int period);
    int locks;
    int limit;
    locks = restarts + reacquires;
    limit = cycle + 4 * period;
    pps_mode = 0;
    pps_period = period;
    next_pps = cycle + 10;
    while (restarts + reacquires == locks && cycle < limit) step();
    pps_mode = 2;
    if (t_fly || t_cyc != 0) fail("the time tag did not lock on PPS");
  endtask

  // Lock with the old limits, stop PPS and bring the new limits into use at the
  // given offset from the cycle that decides the flywheel start with the old ones
  task automatic start_case(input string name, input int unsigned old_nominal,
                            input int unsigned old_tolerance, input int unsigned new_nominal,
                            input int unsigned new_tolerance, input int offset);
    int decide;
    int in_use;
    int expect_at;
    longint unsigned expect_cyc;
    int tag_errors_before;

    // Settle the old limits and lock
    change_limits(1, old_nominal, old_tolerance);
    repeat (8) step();
    lock_on_pps(old_nominal);

    // Predict the start by hand. A start is decided in the first cycle whose count
    // c = cyc + 1 passes N + T of that cycle, and the first flywheel count is c - N.
    decide = cycle + int'(64'(old_nominal + old_tolerance) - t_cyc);
    in_use = decide + offset;
    if (offset >= 1) begin
      expect_at = decide;
    end else begin
      expect_at = decide + int'(new_nominal + new_tolerance) - int'(old_nominal + old_tolerance);
      if (expect_at < in_use) expect_at = in_use;
    end
    expect_cyc = 64'(old_nominal + old_tolerance + 1) + 64'(expect_at - decide);
    expect_cyc -= offset >= 1 ? 64'(old_nominal) : 64'(new_nominal);
    if (expect_at > decide + START_AFTER) expect_at = -1;
    $display("[%0d] %s: locked at nominal %0d tolerance %0d, start decided in %0d, limits in use from %0d",
             cycle, name, old_nominal, old_tolerance, decide, in_use);

    // Change the limits three cycles ahead of their use and run on
    change_limits(in_use - CFG_DELAY - cycle, new_nominal, new_tolerance);
    fly_start_at = -1;
    tag_errors_before = tag_errors;
    while (cycle <= decide + START_AFTER) step();
    start_runs++;

    // Check that the sweep met the start that it was planned for
    if (fly_start_at != expect_at) begin
      fail($sformatf("%s offset %0d: flywheel start in %0d, planned for %0d", name, offset,
                     fly_start_at, expect_at));
    end else if (expect_at >= 0) begin
      check(fly_start_cyc, expect_cyc, $sformatf("%s offset %0d: first flywheel count", name, offset));
      start_checked++;
    end
    $display("[%0d] %s offset %0d: flywheel start in %0d with count %0d, time tag wrong in %0d cycles",
             cycle, name, offset, fly_start_at, fly_start_at >= 0 ? fly_start_cyc : 0,
             tag_errors - tag_errors_before);
  endtask

  // Bring new limits into use with the nominal one cycle ahead of the tolerance, so
  // that one cycle judges an edge on the new nominal and the old tolerance. The edge
  // falls in that cycle plus shift, with a locked count there (spacing 0) or a
  // spacing from an earlier flywheel edge. taken is the restart or re-acquire that
  // the rule gives for it.
  task automatic split_case(input string name, input int unsigned old_nominal,
                            input int unsigned old_tolerance, input int unsigned new_nominal,
                            input int unsigned new_tolerance, input int count, input int spacing,
                            input int shift, input bit taken);
    int judged;
    int mixed;
    int first;
    int tag_errors_before;
    longint unsigned want_nominal;
    longint unsigned want_tolerance;

    // Lock, start to flywheel where asked, then take the old limits. A large old
    // N + T would hold the lock for long, so the flywheel starts on 1024 and 255.
    change_limits(1, 1024, 255);
    repeat (8) step();
    lock_on_pps(1024);
    if (spacing != 0) while (!t_fly) step();
    change_limits(1, old_nominal, old_tolerance);
    repeat (8) step();

    // Place the judged edge at the planned count, or after a first flywheel edge
    if (spacing == 0) begin
      judged = cycle + count - 9;
    end else begin
      first = cycle + 10;
      next_early = first - 2;
      while (cycle <= first) step();
      if (!t_fly || edge_at != first) fail($sformatf("%s: no flywheel edge in %0d", name, first));
      judged = first + spacing;
    end
    mixed = judged - shift;
    change_limits(mixed - CFG_DELAY - cycle, new_nominal, new_tolerance);
    next_early = judged - 2;
    tag_errors_before = tag_errors;
    while (cycle <= judged) step();

    // Check that the model judged the planned edge on the limits of its cycle
    want_nominal = shift < 0 ? 64'(old_nominal) : 64'(new_nominal);
    want_tolerance = shift <= 0 ? 64'(old_tolerance) : 64'(new_tolerance);
    if (edge_at != judged) fail($sformatf("%s: last edge in %0d, planned for %0d", name, edge_at, judged));
    check(edge_nominal, want_nominal, $sformatf("%s shift %0d: nominal at the edge", name, shift));
    check(edge_tolerance, want_tolerance, $sformatf("%s shift %0d: tolerance at the edge", name, shift));
    check(64'(edge_flywheel), 64'(spacing != 0), $sformatf("%s shift %0d: flywheel at the edge", name, shift));
    if (spacing == 0) check(edge_count, 64'(count), $sformatf("%s shift %0d: count at the edge", name, shift));
    else check(edge_spacing, 64'(spacing), $sformatf("%s shift %0d: spacing at the edge", name, shift));
    check(64'(edge_taken), 64'(taken), $sformatf("%s shift %0d: edge taken", name, shift));

    // Run on with the tag compared in every cycle
    repeat (2000) step();
    split_runs++;
    $display("[%0d] %s shift %0d: edge in %0d on nominal %0d tolerance %0d, taken %0d, time tag wrong in %0d cycles",
             cycle, name, shift, judged, edge_nominal, edge_tolerance, edge_taken,
             tag_errors - tag_errors_before);
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "counters";
    void'($value$plusargs("error_lines=%d", error_lines));
    if ($value$plusargs("seed=%d", seed)) rng = 64'(seed) * 64'h2545_F491_4F6C_DD1D + 7;
    cycle = 0;
    if (test_name == "counters_nominal") begin
      cfg_nominal   = `TK_DEF_TIME_NOMINAL;
      cfg_tolerance = `TK_DEF_TIME_TOLERANCE;
    end
    if (test_name == "counters_limits_split") begin
      pps_mode = 2;
      pps_period = 1024;
    end
    if (test_name == "counters_nominal_start") begin
      cfg_nominal   = 27'd1024;
      cfg_tolerance = 24'd255;
      tolerance_lag = 0;
      pps_mode = 2;
      pps_period = 1024;
    end
    repeat (5) @(posedge clk);

    if (test_name == "counters_stuck") begin
      // Local resets in traffic keep every count and the time tag
      lrst_permille = 3;
      run_pps(0, 1000, 5200, 300);
      run_pps(2, 1000, 3500, 1000);
      run_pps(1, 1000, 4300, 200);
      lrst_permille = 0;
      // A stuck spacing, locked and flywheeling, is held until a local reset
      stuck_at = cycle + 3200;
      run_pps(0, 1008, 4300, 437);
      run_pps(0, 1000, 3000, 500);
      stuck_at = cycle + 2400;
      run_pps(2, 1000, 2600, 1000);
      run_pps(0, 995, 5000, 250);
      stuck_at = cycle + 2200;
      run_pps(2, 1000, 4000, 1000);
      run_pps(0, 1000, 5000, 700);
      $display(
          "[%0d] local resets %0d, edges not measured %0d, stuck recoveries %0d (%0d flywheeling), re-acquired %0d",
          cycle, local_resets, reset_edges, stuck_recoveries, stuck_in_flywheel, reacquires);
      if (stuck_recoveries != 3 || stuck_in_flywheel != 2)
        fail("expected three recoveries, two while flywheeling");
      if (local_resets < 30) fail("too few local resets");
      if (reset_edges == 0) fail("no edge met a reset or a stuck spacing");
      if (reacquires < 3) fail("the time tag did not re-acquire after the resets");
    end else if (test_name == "counters_nominal") begin
      // Locked from reset with no PPS, then the nominal lowered far below the count
      change_limits(3340, 1024, 255);
      run_pps(2, 1024, 6000, 1024);
      // Raised while flywheeling, so that the count runs past 1024, then lowered below it
      change_limits(300, 30000, 255);
      run_pps(2, 1024, 1800, 1024);
      change_limits(100, 1024, 255);
      run_pps(2, 1024, 3000, 1024);
      // Lowered and raised while flywheeling, at random counts
      for (int k = 0; k < 8; k++) begin
        int unsigned nominal;
        nominal = 1024 + below(3000);
        change_limits(1 + below(2500), nominal, below(nominal / 4));
        run_pps(2, 1024, 3000, 1024);
      end
      // Re-acquire on a PPS at the nominal in use. Then lower the nominal while locked,
      // 1,400 cycles after an edge, so that the count passes the new limit
      change_limits(10, 2000, 100);
      run_pps(0, 2000, 8000, 700);
      change_limits(100, 1500, 100);
      run_pps(0, 1500, 6000, 700);
      // Outage at the new nominal, then lowered below the count once more, near 1,300
      run_pps(2, 1500, 4000, 1500);
      change_limits(int'((64'd2800 - t_cyc) % 64'd1500), 1024, 200);
      run_pps(2, 1024, 3000, 1024);
      $display("[%0d] limit changes %0d, cycles flywheeling at or above the nominal %0d, re-acquired %0d",
               cycle, limit_changes, above_nominal, reacquires);
      if (limit_changes != 14) fail("a planned limit change was not applied");
      if (above_nominal < 3) fail("too few flywheel counts above a lowered nominal");
      if (reacquires < 1) fail("the time tag did not re-acquire at the new nominal");
    end else if (test_name == "counters_nominal_start") begin
      // Sweep the first cycle of the new limits from three before to three after the decision.
      // A nominal of 300 lies below the register range, which the unit does not check, and
      // makes the first flywheel counts wrap 44 cycles after the start.
      for (int offset = -3; offset <= 3; offset++) begin
        start_case("raised", 1024, 255, 96000000, 255, offset);
        start_case("lowered", 2000, 0, 1024, 0, offset);
        start_case("lowered to 300", 1024, 255, 300, 255, offset);
        start_case("first count past the new nominal", 4200, 1040, 1024, 255, offset);
        start_case("first count below the new nominal", 4000, 999, 1024, 255, offset);
        start_case("tolerance lowered", 2000, 450, 2000, 100, offset);
        start_case("tolerance raised", 2000, 100, 2000, 450, offset);
      end
      $display("[%0d] start cases %0d, planned starts checked %0d, limit changes %0d", cycle,
               start_runs, start_checked, limit_changes);
      if (start_runs != 49 || limit_changes != 98) fail("a start case or limit change was not run");
    end else if (test_name == "counters_limits_split") begin
      // Locked edges in the cycle before, in and after the one with the new nominal and the old
      // tolerance. N - T is below 0 or exactly 0 in the first three, and in the last it is
      // positive and calls early an edge that both pairs alone would take.
      for (int shift = -1; shift <= 1; shift++) begin
        split_case("locked 1024 255 after 96000000 4800", 96000000, 4800, 1024, 255, 300, 0, shift,
                   shift == 0);
        split_case("locked 1024 0 after 96000000 4800", 96000000, 4800, 1024, 0, 300, 0, shift,
                   shift == 0);
        split_case("locked 4000 100 after 20000 4000", 20000, 4000, 4000, 100, 300, 0, shift,
                   shift == 0);
        split_case("locked 3000 700 after 2000 450", 2000, 450, 3000, 700, 2400, 0, shift, shift != 0);
      end

      // Flywheel spacings judged in the same three cycles
      for (int shift = -1; shift <= 1; shift++) begin
        split_case("flywheel 1024 255 after 20000 4000", 20000, 4000, 1024, 255, 0, 2000, shift,
                   shift == 0);
        split_case("flywheel 4000 100 after 20000 4000", 20000, 4000, 4000, 100, 0, 2000, shift,
                   shift == 0);
        split_case("flywheel 3000 700 after 2000 450", 2000, 450, 3000, 700, 0, 2400, shift, shift != 0);
      end
      $display("[%0d] split cases %0d, limit changes %0d", cycle, split_runs, limit_changes);
      if (split_runs != 21) fail("a split case was not run");
    end else begin
      // Locked on a nominal PPS
      run_pps(0, 1000, 5200, 300);
      // Early pulses are ignored and counted, three of them while locked
      early_permille = 1000;
      run_pps(1, 1000, 3000, 100);
      early_permille = 500;
      run_pps(1, 1000, 5200, 1000);
      // Slow and fast clocks within tolerance
      run_pps(0, 1015, 4200, 1015);
      run_pps(0, 985, 4200, 985);
      // Outage, then PPS back on a drifting clock at a new phase
      run_pps(2, 1000, 3500, 1000);
      run_pps(0, 1012, 4300, 437);
      run_pps(2, 1000, 6000, 1000);
      run_pps(0, 990, 4300, 811);
      // Outage with single stray edges, then a clean return
      run_pps(2, 1000, 2500, 1000);
      run_pps(1, 1700, 3500, 100);
      run_pps(0, 1000, 4500, 333);
      // Returns without a pending mission time, alternately before and past the half second
      mtime_on = 1'b0;
      for (int r = 0; r < 8; r++) begin
        int period;
        int target;
        int first;
        run_pps(2, 1000, 2600, 1000);
        period = 990 + below(20);
        target = r % 2 == 0 ? 50 + below(400) : 550 + below(400);
        // Place the first pulse so that the second, which re-acquires, meets the
        // flywheel count drawn for it. Its edge is seen two cycles after the pulse.
        first = int'((64'(target) + 3000 - 3 - t_cyc - 64'(period)) % 1000);
        if (first == 0) first = 1000;
        run_pps(0, period, 3200, first);
      end
      mtime_on = 1'b1;
      // Random mixture
      repeat (10) run_pps(below(3), 960 + below(80), 1500 + below(4000), 1 + below(900));
    end

    $display(
        "[%0d] edges %0d, restarts %0d, re-acquired %0d, early %0d, flywheel cycles %0d, upsets %0d",
        cycle, edges, restarts, reacquires, m_early, fly_cycles, upsets);
    $display("re-acquired with pending time %0d, past half second %0d, before half second %0d",
             reacq_kind[0], reacq_kind[1], reacq_kind[2]);
    if (test_name == "counters" || test_name == "counters_upset") begin
      if (reacq_kind[0] == 0 || reacq_kind[1] == 0 || reacq_kind[2] == 0)
        fail("a re-acquire case was never reached");
      if (m_early < 3) fail("too few early pulses");
    end
    if (test_name == "counters_upset") begin
      $display("mismatch flag copies set alone %0d, cleared after a real upset %0d", seen_set,
               seen_cleared);
      if (upsets < 100) fail("too few upsets");
      if (seen_set < 10 || seen_cleared < 10) fail("too few upsets of the mismatch flag");
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(64'(MAX_CYCLES) * 10 + 1000);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1);
  end

endmodule
