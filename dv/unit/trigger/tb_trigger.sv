// Trigger unit testbench

`timescale 1ns / 1ps
`include "tk_defs.vh"

module tb_trigger;

  localparam N_ENG = 16;
  localparam N_OUT = 16;
  localparam MAX_CYCLES = 400000;
  localparam MAX_TICKS = MAX_CYCLES / 16 + 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  reg settle = 1'b0;
  reg out_settle = 1'b0;
  reg [15:0] timebase = 16'h0000;
  reg busy = 1'b0;
  reg commit_inhibit = 1'b0;
  reg unit_inhibit = 1'b0;
  reg msg_room = 1'b1;
  reg evt_valid = 1'b0;
  reg [15:0] evt_t0 = 16'h0000;
  reg [10:0] evt_summary = 11'h000;
  reg nn_valid = 1'b0;
  reg [N_OUT-1:0] nn_spikes = '0;
  reg [3:0] nn_flags = 4'h0;
  reg [N_ENG-1:0] presc_pass = '1;
  reg [7:0] cfg_latency = 8'd192;
  reg [5:0] cfg_window = 6'd8;
  reg [N_ENG-1:0] cfg_enable = '0;
  reg [N_ENG*32-1:0] cfg_require = '0;
  reg [N_ENG*32-1:0] cfg_forbid = '0;
  reg [6:0] cfg_policy = 7'h02;
  reg [15:0] cfg_deadtime = 16'd0;

  wire trigger_accept;
  wire decide_stb;
  wire [2:0] decide_class;
  wire [N_ENG-1:0] eng_fired;
  wire [N_ENG-1:0] eng_passed;
  wire [N_ENG-1:0] presc_step;
  wire acc_stb;
  wire [15:0] acc_summary;
  wire [N_OUT-1:0] acc_neural;
  wire cycle_dead;
  wire in_flight;
  wire flight_ecc_fault;
  wire flight_corrected;
  wire heartbeat;
  wire tmr_mismatch;

  always #5 clk = ~clk;

  tk_trigger #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .local_rst_i      (local_rst),
      .settle_i         (settle),
      .out_settle_i     (out_settle),
      .timebase_i       (timebase),
      .busy_i           (busy),
      .commit_inhibit_i (commit_inhibit),
      .unit_inhibit_i   (unit_inhibit),
      .msg_room_i       (msg_room),
      .evt_valid_i      (evt_valid),
      .evt_t0_i         (evt_t0),
      .evt_summary_i    (evt_summary),
      .nn_valid_i       (nn_valid),
      .nn_spikes_i      (nn_spikes),
      .nn_flags_i       (nn_flags),
      .presc_pass_i     (presc_pass),
      .cfg_latency_i    (cfg_latency),
      .cfg_window_i     (cfg_window),
      .cfg_eng_enable_i (cfg_enable),
      .cfg_eng_require_i(cfg_require),
      .cfg_eng_forbid_i (cfg_forbid),
      .cfg_policy_i     (cfg_policy),
      .cfg_deadtime_i   (cfg_deadtime),
      .trigger_accept_o (trigger_accept),
      .decide_stb_o     (decide_stb),
      .decide_class_o   (decide_class),
      .eng_fired_o      (eng_fired),
      .eng_passed_o     (eng_passed),
      .presc_step_o     (presc_step),
      .acc_stb_o        (acc_stb),
      .acc_summary_o    (acc_summary),
      .acc_neural_o     (acc_neural),
      .cycle_dead_o     (cycle_dead),
      .in_flight_o      (in_flight),
      .flight_ecc_fault_o(flight_ecc_fault),
      .flight_corrected_o(flight_corrected),
      .heartbeat_o      (heartbeat),
      .tmr_mismatch_o   (tmr_mismatch)
  );

  // Seeded generator
  longint unsigned rng = 64'h9E37_79B9_7F4A_7C15;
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

  // Stimulus and model histories, by absolute cycle
  bit busy_h[MAX_CYCLES];
  bit room_h[MAX_CYCLES];
  bit lrst_h[MAX_CYCLES];
  bit settle_h[MAX_CYCLES];
  bit osettle_h[MAX_CYCLES];
  bit tick_present[MAX_TICKS];
  bit [N_OUT-1:0] tick_spikes[MAX_TICKS];
  bit [3:0] tick_flags[MAX_TICKS];

  // Events waiting for their decision, keyed by decision cycle
  int ev_t0[int];
  bit [10:0] ev_summary[int];
  int close_at[int];

  // Model state
  int cycle;
  bit last_dead;
  int errors = 0;
  int deadtime_model = 0;
  int presc_count[N_ENG];
  int class_seen[5];
  int decisions = 0;
  int two_apart = 0;
  int last_decision = -10;
  int in_flight_model = 0;
  int max_in_flight = 0;
  string test_name;

  int presc_limit[N_ENG];
  int lat_list[3] = '{96, 192, 255};
  int last_flip[128];

  // Stimulus settings of the current phase
  int lat;
  int win;
  int open_permille;
  bit storm;
  int next_open;
  int busy_left = 0;
  int room_left = 0;
  int lrst_left = 0;
  int settle_left = 0;
  int olrst_left = 0;
  int osettle_left = 0;
  int commit_left = 0;
  int unit_left = 0;
  bit upsets = 1'b0;
  int upset_count = 0;
  int corrected_heads = 0;

  // Corrected entries: slot of each push, flips held by each slot, and the pops to count
  int push_total = 0;
  int slot_flips[128];
  int flips_before[128];
  int write_slot[int];
  int pop_slot[int];
  int head_flip_cycle = -1;
  int corrected_pops = 0;
  bit disturb = 1'b1;

  // Uncorrectable entries: the decision cycle each event is expected at, in
  // queue order, and the cycles at which a fault report is expected
  int last_expected_decision = -100;
  int bad_permille = 0;
  int bad_pending[int];
  int bad_entries = 0;
  int bad_decided = 0;
  int fault_due[int];
  int faults_seen = 0;
  int behind_bad = 0;
  bit last_was_bad = 1'b0;

  // Local resets: events caught by one, by decision cycle, and their ages at its start
  bit through_reset[int];
  int reset_ages[16];
  int reset_live = 0;
  int reset_dead = 0;
  int reset_starts = 0;
  bit accept_all = 1'b0;

  // Upsets of one copy of the stage, ring and output triplets
  bit stage_upsets = 1'b0;
  int stage_upset_count = 0;
  int stage_hits[14];
  bit stage_flip_now = 1'b0;
  bit pointer_flip_now = 1'b0;
  int mismatch_cycles = 0;

  // Stuck state and heartbeat
  bit stuck = 1'b0;
  int stuck_at = -1;
  int beat_low_cycles = 0;
  int stuck_recoveries = 0;
  int beat_check_from = 2;

  task automatic fail(input string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, msg);
  endtask

  // Reference decision of one event
  task automatic model_decide(input int t0, input bit [10:0] summary, input int d,
                              output bit [2:0] cls, output bit [N_ENG-1:0] fired,
                              output bit [N_ENG-1:0] passed, output bit [15:0] full_summary,
                              output bit [N_OUT-1:0] neural);
    bit [3:0] flags;
    bit [31:0] cond;
    bit dead;
    bit degraded;
    int k;
    neural = '0;
    flags  = 4'h0;
    for (k = (t0 - 2 - 15) / 16 - 1; k <= (t0 + win - 1) / 16 + 1; k++) begin
      if (k >= 0 && 16 * k + 15 >= t0 - 2 && 16 * k <= t0 + win - 1) begin
        if (tick_present[k]) begin
          neural |= tick_spikes[k];
          flags |= tick_flags[k];
        end else begin
          flags[`TK_NNF_HELD] = 1'b1;
        end
      end
    end
    full_summary = {1'b0, flags, summary};
    cond = {neural, full_summary};
    for (int e = 0; e < N_ENG; e++) begin
      fired[e] = cfg_enable[e] && ((cond & cfg_require[e*32+:32]) == cfg_require[e*32+:32]) &&
          ((cond & cfg_forbid[e*32+:32]) == 0);
      passed[e] = fired[e] && presc_count[e] == 0;
    end
    dead = busy_h[d-3] || deadtime_model != 0 || !room_h[d-1] || lrst_h[d-1] || settle_h[d-1] || osettle_h[d-1];
    degraded = |(full_summary[14:8] & cfg_policy);
    if (dead) cls = `TK_CLASS_DEAD;
    else if (fired == 0) cls = `TK_CLASS_NO_ENGINE;
    else if (passed == 0) cls = `TK_CLASS_PRESCALED;
    else if (degraded) cls = `TK_CLASS_POLICY;
    else cls = `TK_CLASS_ACCEPTED;
  endtask

  // Random engine set for a phase
  task automatic random_engines();
    int b;
    cfg_enable = rnd();
    for (int e = 0; e < N_ENG; e++) begin
      bit [31:0] req;
      bit [31:0] forb;
      req = 0;
      forb = 0;
      // Draw from the summary bits that events set often, and from the neural bits
      b = below(8);
      req[b] = 1'b1;
      if (chance(400)) req[16+below(16)] = 1'b1;
      if (chance(300)) forb[below(11)] = 1'b1;
      if (chance(150)) forb[16+below(16)] = 1'b1;
      forb &= ~req;
      cfg_require[e*32+:32] = req;
      cfg_forbid[e*32+:32]  = forb;
    end
  endtask

  // Cycles of traffic and of drain, taken by the one step runner below. The runner
  // holds the only copy of the cycle step, because Verilator expands a task at every
  // call site and thirty copies of the step took the C++ compiler nine minutes.
  int run_traffic = 0;
  int run_drain = 0;
  bit run_busy = 1'b0;

  initial begin
    forever begin
      wait (run_busy);
      repeat (run_traffic) step(1'b1);
      repeat (run_drain) step(1'b0);
      run_busy = 1'b0;
    end
  end

  // One phase of traffic, then a drain
  task automatic run_phase(input int latency, input int window, input int cycles,
                           input int permille, input bit storm_mode, input int deadtime,
                           input int presc_max);
    lat = latency;
    win = window;
    open_permille = permille;
    storm = storm_mode;
    cfg_latency = latency[7:0];
    cfg_window = window[5:0];
    cfg_deadtime = deadtime[15:0];
    cfg_policy = rnd();
    random_engines();
    for (int e = 0; e < N_ENG; e++) begin
      // The prescale values sit in the counters unit; only the model needs them
      presc_limit[e] = below(presc_max + 1);
    end
    if (accept_all) begin
      // Accept every live event, so its summary and neural vector are compared
      cfg_enable[0] = 1'b1;
      cfg_require[31:0] = '0;
      cfg_forbid[31:0] = '0;
      presc_limit[0] = 0;
      cfg_policy = '0;
    end
    $display("[%0d] phase L=%0d W=%0d storm=%0d deadtime=%0d", cycle, latency, window, storm_mode,
             deadtime);
    next_open = cycle + 4;
    run_traffic = cycles;
    run_drain = latency + 40;
    run_busy = 1'b1;
    wait (!run_busy);
  endtask

  // Advance one cycle: drive, check, update the model
  task automatic step(input bit open_allowed);
    bit [2:0] cls;
    bit [N_ENG-1:0] fired;
    bit [N_ENG-1:0] passed;
    bit [15:0] full_summary;
    bit [N_OUT-1:0] neural;
    bit exp_dead;
    bit exp_decide;
    bit exp_accept;
    int n;

    @(posedge clk);
    #1;
    n = cycle;
    if (n >= MAX_CYCLES - 8) begin
      $display("FAIL %s: cycle budget exceeded", test_name);
      $fatal(1);
    end
    timebase = n[15:0];

    // Disturbances
    if (disturb) begin
      if (busy_left == 0 && chance(3)) busy_left = chance(100) ? 1000 + below(3000) : 1 + below(60);
      if (room_left == 0 && chance(4)) room_left = 1 + below(30);
      if (lrst_left == 0 && settle_left == 0 && chance(1) && chance(300)) begin
        lrst_left   = 16;
        settle_left = 16 + 128;
      end
      if (olrst_left == 0 && osettle_left == 0 && chance(1) && chance(300)) begin
        olrst_left   = 16;
        osettle_left = 16 + 128;
      end
      if (commit_left == 0 && chance(1)) commit_left = 1 + below(200);
      if (unit_left == 0 && chance(1)) unit_left = 1 + below(150);
    end
    busy = busy_left != 0;
    msg_room = room_left == 0;
    local_rst = lrst_left != 0;
    settle = settle_left != 0;
    out_settle = osettle_left != 0;
    commit_inhibit = commit_left != 0;
    unit_inhibit = unit_left != 0 || settle;
    busy_h[n] = busy;
    room_h[n] = msg_room;
    lrst_h[n] = local_rst;
    settle_h[n] = settle;
    osettle_h[n] = out_settle;
    if (busy_left) busy_left--;
    if (room_left) room_left--;
    if (lrst_left) lrst_left--;
    if (settle_left) settle_left--;
    if (olrst_left) olrst_left--;
    if (osettle_left) osettle_left--;
    if (commit_left) commit_left--;
    if (unit_left) unit_left--;

    // Open windows, and close them W cycles later
    if (open_allowed && n >= next_open && (storm || chance(open_permille))) begin
      close_at[n+win] = n;
      next_open = n + win + 1;
    end
    evt_valid = 1'b0;
    if (close_at.exists(n)) begin
      int t0;
      bit [10:0] summary;
      t0 = close_at[n];
      close_at.delete(n);
      summary = 11'(rnd() & rnd()) | 11'(1 << below(8));
      if (!chance(100)) summary[10:8] = 3'b000;
      evt_valid = 1'b1;
      write_slot[n+1] = push_total % 128;
      pop_slot[t0+lat-4] = push_total % 128;
      push_total++;
      evt_t0 = t0[15:0];
      evt_summary = summary;
      if (bad_permille != 0 && chance(bad_permille)) begin
        int head;
        int decide_at;
        // The entry reaches the head three cycles after its window closes,
        // or two cycles before the decision of the entry ahead of it
        head = n + 3;
        if (last_expected_decision - 2 > head) head = last_expected_decision - 2;
        decide_at = head + 4;
        bad_pending[n+2] = int'(dut.u_flight.wr_ptr);
        fault_due[head+1] = t0;
        bad_entries++;
        if (ev_t0.exists(decide_at)) fail("two events share a decision cycle in the testbench");
        ev_t0[decide_at] = -1 - t0;
        ev_summary[decide_at] = summary;
        last_expected_decision = decide_at;
        last_was_bad = 1'b1;
      end else begin
        if (last_was_bad) behind_bad++;
        last_was_bad = 1'b0;
        if (ev_t0.exists(t0 + lat)) fail("two events share a decision cycle in the testbench");
        ev_t0[t0+lat] = t0;
        ev_summary[t0+lat] = summary;
        last_expected_decision = t0 + lat;
      end
    end

    // Flip two bits of a marked entry once it is stored
    if (bad_pending.exists(n)) begin
      int first_bit;
      int second_bit;
      first_bit  = below(26);
      second_bit = (first_bit + 1 + below(25)) % 26;
      `TB_FLIGHT_MEM[bad_pending[n]][first_bit]  = ~`TB_FLIGHT_MEM[bad_pending[n]][first_bit];
      `TB_FLIGHT_MEM[bad_pending[n]][second_bit] = ~`TB_FLIGHT_MEM[bad_pending[n]][second_bit];
      bad_pending.delete(n);
    end

    // Note the events open or in flight when a trigger or output unit reset starts
    if (n >= 1 && ((local_rst && !lrst_h[n-1]) || (osettle_h[n] && !osettle_h[n-1]))) begin
      reset_starts++;
      foreach (ev_t0[d]) begin
        if (ev_t0[d] >= 0) begin
          through_reset[d] = 1'b1;
          reset_ages[((n - ev_t0[d]) / 16) % 16]++;
        end
      end
      foreach (close_at[c]) begin
        through_reset[close_at[c]+lat] = 1'b1;
        reset_ages[((n - close_at[c]) / 16) % 16]++;
      end
    end

    // Neural tick outputs at 16k + 60
    nn_valid = 1'b0;
    if (n % 16 == 12 && n >= 60) begin
      int k;
      k = (n - 60) / 16;
      tick_present[k] = !chance(30);
      tick_spikes[k] = N_OUT'(rnd() & rnd() & rnd());
      tick_flags[k] = 4'(chance(60) ? (1 << below(4)) : 0);
      if (tick_present[k]) begin
        nn_valid  = 1'b1;
        nn_spikes = tick_spikes[k];
        nn_flags  = tick_flags[k];
      end else begin
        nn_spikes = N_OUT'(rnd());
        nn_flags  = 4'(rnd());
      end
    end

    for (int e = 0; e < N_ENG; e++) presc_pass[e] = presc_count[e] == 0;

    // Upsets from outside, one bit at a time. A head entry is read from the slot as it
    // stood in the last cycle, and a write at the end of this cycle replaces its flips.
    flips_before = slot_flips;
    pointer_flip_now = 1'b0;
    if (upsets && n % 97 == 0) inject_upset();
    if (write_slot.exists(n)) begin
      slot_flips[write_slot[n]] = 0;
      write_slot.delete(n);
    end
    stage_flip_now = stage_upsets && n % 7 == 3;
    if (stage_flip_now) inject_stage_upset();

    // Stuck deadtime: a count above its load in all three copies, placed on a
    // cycle without a decision because the decision of this cycle was taken before
    if (stuck_at == n && !ev_t0.exists(n)) begin
      deposit_stuck_deadtime();
      stuck = 1'b1;
      deadtime_model = 65535;
      $display("[%0d] deadtime count 0xFFFF above its load 0 deposited in all copies", n);
    end else if (stuck_at == n) begin
      stuck_at++;
    end

    #1;

    if (dut.head_valid && dut.head_single_err) corrected_heads++;

    // An entry leaving the queue with one flip counts once
    begin
      bit expect_corrected;
      expect_corrected = 1'b0;
      if (pop_slot.exists(n)) begin
        expect_corrected = flips_before[pop_slot[n]] + (head_flip_cycle == n ? 1 : 0) == 1;
        pop_slot.delete(n);
      end
      if (flight_corrected !== expect_corrected)
        fail($sformatf("corrected entry pulse %b, model %b", flight_corrected, expect_corrected));
      if (expect_corrected) corrected_pops++;
    end

    // Expected outputs of this cycle
    exp_decide = ev_t0.exists(n);
    exp_accept = 1'b0;
    if (exp_decide && ev_t0[n] < 0) begin
      // An uncorrectable entry is DEAD and counts no engine
      cls = `TK_CLASS_DEAD;
      fired = '0;
      passed = '0;
      class_seen[cls]++;
      decisions++;
      bad_decided++;
      last_decision = n;
      if (!decide_stb) fail($sformatf("missing early decision of bad t0=%0d", -1 - ev_t0[n]));
      else if (decide_class !== `TK_CLASS_DEAD)
        fail($sformatf("bad t0=%0d class %0d, expected DEAD", -1 - ev_t0[n], decide_class));
      else if (eng_fired !== 0 || eng_passed !== 0 || presc_step !== 0)
        fail($sformatf("bad t0=%0d decided with engine bits", -1 - ev_t0[n]));
    end else if (exp_decide) begin
      model_decide(ev_t0[n], ev_summary[n], n, cls, fired, passed, full_summary, neural);
      exp_accept = cls == `TK_CLASS_ACCEPTED;
      class_seen[cls]++;
      decisions++;
      if (n - last_decision == 2) two_apart++;
      last_decision = n;
      if (!decide_stb) fail($sformatf("missing decision of t0=%0d", ev_t0[n]));
      else begin
        if (decide_class !== cls)
          fail($sformatf("t0=%0d class %0d, expected %0d", ev_t0[n], decide_class, cls));
        if (cls != `TK_CLASS_DEAD) begin
          if (eng_fired !== fired)
            fail($sformatf("t0=%0d fired %h, expected %h", ev_t0[n], eng_fired, fired));
          if (eng_passed !== passed)
            fail($sformatf("t0=%0d passed %h, expected %h", ev_t0[n], eng_passed, passed));
          if (presc_step !== fired)
            fail($sformatf("t0=%0d step %h, expected %h", ev_t0[n], presc_step, fired));
        end else if (eng_fired !== 0 || eng_passed !== 0 || presc_step !== 0) begin
          fail($sformatf("t0=%0d dead decision with engine bits", ev_t0[n]));
        end
        if (exp_accept) begin
          if (acc_summary !== full_summary)
            fail($sformatf("t0=%0d summary %h, expected %h", ev_t0[n], acc_summary, full_summary));
          if (acc_neural !== neural)
            fail($sformatf("t0=%0d neural %h, expected %h", ev_t0[n], acc_neural, neural));
        end
      end
    end else if (decide_stb) begin
      fail("decision without an event due");
    end
    if (trigger_accept !== exp_accept)
      fail($sformatf("accept %0d, expected %0d", trigger_accept, exp_accept));
    if (acc_stb !== exp_accept) fail("acc_stb differs from accept");

    exp_dead = (n >= 3 && busy_h[n-3]) || deadtime_model != 0 || (n >= 1 && !room_h[n-1]) || commit_inhibit ||
        unit_inhibit || local_rst || settle || out_settle;
    // The state of each cycle leaves the unit registered, in the next cycle
    if (n >= 5 && cycle_dead !== last_dead)
      fail($sformatf("cycle_dead %0d, expected %0d for the cycle before", cycle_dead, last_dead));
    last_dead = exp_dead;

    // Flag a triplet mismatch exactly in the cycles with a flipped copy of a
    // stage or a queue pointer. Deposits hit all three copies and report nothing.
    if (tmr_mismatch) mismatch_cycles++;
    if (n >= 1 && tmr_mismatch !== (stage_flip_now | pointer_flip_now))
      fail($sformatf("tmr_mismatch %0d, expected %0d", tmr_mismatch,
                     stage_flip_now | pointer_flip_now));

    // One fault report per uncorrectable entry, the cycle after it reaches the head
    if (flight_ecc_fault) faults_seen++;
    if (flight_ecc_fault !== fault_due.exists(n))
      fail($sformatf("flight ECC fault %0d, expected %0d", flight_ecc_fault, fault_due.exists(n)));
    if (fault_due.exists(n)) fault_due.delete(n);

    // Beat every cycle unless the deadtime was left stuck
    if (n >= beat_check_from && !stuck && heartbeat !== 1'b1) fail("heartbeat missing in a legal state");
    if (stuck && n > stuck_at + 1) begin
      if (!local_rst && heartbeat !== 1'b0) fail("heartbeat while the deadtime is stuck");
      if (heartbeat === 1'b0) beat_low_cycles++;
    end

    in_flight_model = 0;
    foreach (ev_t0[d]) begin
      int t0;
      t0 = ev_t0[d] < 0 ? -1 - ev_t0[d] : ev_t0[d];
      if (t0 + win + 1 <= n && d >= n) in_flight_model++;
    end
    if (in_flight_model > max_in_flight) max_in_flight = in_flight_model;
    if (in_flight !== (in_flight_model != 0))
      fail($sformatf("in_flight %0d, expected %0d events", in_flight, in_flight_model));

    // Model state for the next cycle
    if (exp_decide && through_reset.exists(n)) begin
      if (cls == `TK_CLASS_DEAD) reset_dead++;
      else reset_live++;
      through_reset.delete(n);
    end
    if (exp_decide) begin
      ev_t0.delete(n);
      ev_summary.delete(n);
      if (cls != `TK_CLASS_DEAD) begin
        for (int e = 0; e < N_ENG; e++) begin
          if (fired[e]) presc_count[e] = presc_count[e] >= presc_limit[e] ? 0 : presc_count[e] + 1;
        end
      end
    end
    if (local_rst) begin
      deadtime_model = 0;
      if (stuck && n > stuck_at + 2) begin
        stuck = 1'b0;
        stuck_recoveries++;
        beat_check_from = n + 2;
        $display("[%0d] local reset cleared the stuck deadtime after %0d silent cycles", n,
                 beat_low_cycles);
      end
    end else if (stuck) deadtime_model = 65535;
    else if (exp_accept) deadtime_model = cfg_deadtime;
    else if (deadtime_model != 0) deadtime_model--;
    cycle++;
  endtask

  // Flip one bit of a stored in-flight entry, the head register or a pointer copy
  task automatic inject_upset();
    int which;
    int bitpos;
    which = below(4);
    upset_count++;

    // Move a head register flip to a slot while the head entry already holds a
    // flip in its slot, because the register reloads that word every cycle and
    // the two flips would meet in one code word.
    if (which == 1 && dut.head_valid && slot_flips[dut.u_flight.rd_ptr] != 0) which = 0;

    case (which)
      0: begin
        int index;
        // Keep to one upset per stored entry over its lifetime, as single upsets are the target
        index = below(128);
        while (last_flip[index] != 0 && cycle - last_flip[index] < 600) index = (index + 1) % 128;
        last_flip[index] = cycle;
        bitpos = below(26);
        `TB_FLIGHT_MEM[index][bitpos] = ~`TB_FLIGHT_MEM[index][bitpos];
        slot_flips[index]++;
      end
      1: begin
        bitpos = below(26);
        dut.head_code_reg[bitpos] = ~dut.head_code_reg[bitpos];
        head_flip_cycle = cycle;
      end
      2: begin
        bitpos = below(7);
        `TB_FLIGHT_RD_COPY[bitpos] = ~`TB_FLIGHT_RD_COPY[bitpos];
        pointer_flip_now = 1'b1;
      end
      default: begin
        bitpos = below(8);
        `TB_FLIGHT_LEVEL_COPY[bitpos] = ~`TB_FLIGHT_LEVEL_COPY[bitpos];
        pointer_flip_now = 1'b1;
      end
    endcase
  endtask

  // Flip one bit of one copy of a triplet
`define TB_FLIP(path, width) \
    begin \
      bitpos = below(width); \
      case (copy) \
        0: path.copy0_reg[bitpos] = ~path.copy0_reg[bitpos]; \
        1: path.copy1_reg[bitpos] = ~path.copy1_reg[bitpos]; \
        default: path.copy2_reg[bitpos] = ~path.copy2_reg[bitpos]; \
      endcase \
    end

  task automatic inject_stage_upset();
    int copy;
    int which;
    int bitpos;
    copy  = below(3);
    which = below(14);
    stage_upset_count++;
    stage_hits[which]++;
    case (which)
      0: `TB_FLIP(dut.u_s1_valid, 1)
      1: `TB_FLIP(dut.u_s1_data, 18)
      2: `TB_FLIP(dut.u_s2_valid, 1)
      3: `TB_FLIP(dut.u_s2_data, 33)
      4: `TB_FLIP(dut.u_engines.u_s3_valid, 1)
      5: `TB_FLIP(dut.u_engines.u_s3_engines, 17)
      6: `TB_FLIP(dut.u_engines.u_s3_data, 33)
      7: `TB_FLIP(dut.u_engines.u_decision, 5)
      8: `TB_FLIP(dut.u_engines.u_engine_out, 48)
      9: `TB_FLIP(dut.u_engines.u_vector_out, 32)
      10: `TB_FLIP(dut.u_head_valid, 1)
      11: `TB_FLIP(dut.u_head_t0, 9)
      12: `TB_FLIP(dut.u_timebase, 9)
      default: begin
        case (below(16))
          0: `TB_FLIP(dut.u_neural.g_slot[0].u_slot, 20)
          1: `TB_FLIP(dut.u_neural.g_slot[1].u_slot, 20)
          2: `TB_FLIP(dut.u_neural.g_slot[2].u_slot, 20)
          3: `TB_FLIP(dut.u_neural.g_slot[3].u_slot, 20)
          4: `TB_FLIP(dut.u_neural.g_slot[4].u_slot, 20)
          5: `TB_FLIP(dut.u_neural.g_slot[5].u_slot, 20)
          6: `TB_FLIP(dut.u_neural.g_slot[6].u_slot, 20)
          7: `TB_FLIP(dut.u_neural.g_slot[7].u_slot, 20)
          8: `TB_FLIP(dut.u_neural.g_slot[8].u_slot, 20)
          9: `TB_FLIP(dut.u_neural.g_slot[9].u_slot, 20)
          10: `TB_FLIP(dut.u_neural.g_slot[10].u_slot, 20)
          11: `TB_FLIP(dut.u_neural.g_slot[11].u_slot, 20)
          12: `TB_FLIP(dut.u_neural.g_slot[12].u_slot, 20)
          13: `TB_FLIP(dut.u_neural.g_slot[13].u_slot, 20)
          14: `TB_FLIP(dut.u_neural.g_slot[14].u_slot, 20)
          default: `TB_FLIP(dut.u_neural.g_slot[15].u_slot, 20)
        endcase
      end
    endcase
  endtask

  // Place a deadtime count above its load into every copy of the control triplet
  localparam DT_W = 16;

  task automatic deposit_stuck_deadtime();
    logic [2*DT_W+1:0] word;
    word = dut.u_deadtime.u_control.copy0_reg;
    word[2*DT_W+1:2] = {16'h0000, 16'hFFFF};
    dut.u_deadtime.u_control.copy0_reg = word;
    dut.u_deadtime.u_control.copy1_reg = word;
    dut.u_deadtime.u_control.copy2_reg = word;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "trigger";
    if ($value$plusargs("seed=%d", seed)) rng = 64'(seed) * 64'h2545_F491_4F6C_DD1D + 1;
    for (int e = 0; e < N_ENG; e++) presc_count[e] = 0;
    cycle = -6;
    repeat (6) @(posedge clk);
    rst_n = 1'b1;
    cycle = 0;

    if (test_name == "trigger_latency") begin
      // Every latency corner with the narrowest and widest windows
      foreach (lat_list[i]) begin
        run_phase(lat_list[i], 1, 3000, 60, 1'b0, below(30), 3);
        run_phase(lat_list[i], 32, 3000, 60, 1'b0, below(30), 3);
        run_phase(lat_list[i], 1 + below(32), 3000, 80, 1'b0, 0, 2);
      end
      // Back-to-back events at the minimum spacing, up to 128 in flight
      disturb = 1'b0;
      run_phase(255, 1, 1500, 0, 1'b1, 0, 3);
      run_phase(96, 1, 1500, 0, 1'b1, 0, 2);
      disturb = 1'b1;
      run_phase(255, 1, 4000, 0, 1'b1, 3, 3);
      run_phase(192, 4, 4000, 0, 1'b1, 0, 1);
    end else if (test_name == "trigger_flight_ecc") begin
      // Two upsets in one entry, with good events close behind it
      disturb = 1'b0;
      bad_permille = 150;
      run_phase(192, 1, 3000, 0, 1'b1, 0, 3);
      run_phase(96, 4, 3000, 200, 1'b0, 0, 2);
      disturb = 1'b1;
      run_phase(255, 8, 4000, 300, 1'b0, 4, 2);
      bad_permille = 0;
      $display("[%0d] %0d uncorrectable entries, %0d decided early, %0d faults, %0d events decided behind one",
               cycle, bad_entries, bad_decided, faults_seen, behind_bad);
      if (bad_entries < 50 || bad_decided != bad_entries || faults_seen != bad_entries)
        fail("uncorrectable entries were not all decided and reported");
      if (behind_bad < 20) fail("too few good events behind an uncorrectable entry");
    end else if (test_name == "trigger_stuck") begin
      // Stick the deadtime in mid-traffic, let the beat stay low, then reset the unit
      disturb = 1'b0;
      for (int round = 0; round < 3; round++) begin
        stuck_at = cycle + 500 + below(300);
        beat_low_cycles = 0;
        run_phase(192, 1 + below(8), 1500, 150, 1'b0, 0, 2);
        if (!stuck) fail("deposit did not happen");
        $display("[%0d] beat low for %0d cycles, starting the local reset", cycle, beat_low_cycles);
        if (beat_low_cycles < 900) fail("beat returned without a local reset");
        lrst_left   = 16;
        settle_left = 16 + 128;
        run_phase(192, 1 + below(8), 800, 150, 1'b0, 3, 2);
        if (stuck) fail("local reset did not clear the stuck deadtime");
      end
      disturb = 1'b1;
      run_phase(192, 1, 3000, 300, 1'b1, 0, 1);
      if (stuck_recoveries != 3) fail("expected three recoveries");
    end else if (test_name == "trigger_local_reset") begin
      // Trigger and output unit resets with events in flight at every age, at
      // each latency corner, with ticks arriving during the resets
      disturb = 1'b0;
      foreach (lat_list[i]) begin
        for (int round = 0; round < 6; round++) begin
          accept_all = round % 2 == 0;
          fork
            run_phase(lat_list[i], 1 + below(8), 1200, 120, 1'b0, 0, 2);
            begin
              repeat (300 + below(200)) @(posedge clk);
              if (round % 3 == 2) begin
                olrst_left   = 16;
                osettle_left = 16 + 128;
              end else begin
                lrst_left   = 16;
                settle_left = 16 + 128;
              end
              repeat (200 + below(100)) @(posedge clk);
              if (round % 3 == 1) begin
                lrst_left   = 16;
                settle_left = 16 + 128;
              end
            end
          join
        end
      end
      accept_all = 1'b0;
      disturb = 1'b1;
      run_phase(255, 1, 3000, 0, 1'b1, 0, 2);
      $display("[%0d] %0d reset starts, %0d events caught, %0d decided live and %0d DEAD", cycle,
               reset_starts, reset_live + reset_dead, reset_live, reset_dead);
      for (int b = 0; b < 16; b++) begin
        if (reset_ages[b] == 0) fail($sformatf("no event aged %0d to %0d at a reset start", 16 * b, 16 * b + 15));
      end
      if (reset_live < 50 || reset_dead < 50) fail("too few events decided live or DEAD after a reset");
    end else if (test_name == "trigger_stage_upset") begin
      // One copy of a stage, ring or output triplet upset every seven cycles
      stage_upsets = 1'b1;
      disturb = 1'b0;
      accept_all = 1'b1;
      run_phase(192, 4, 5000, 0, 1'b1, 0, 3);
      accept_all = 1'b0;
      disturb = 1'b1;
      run_phase(255, 1, 6000, 0, 1'b1, 3, 3);
      run_phase(96, 16, 6000, 250, 1'b0, 5, 2);
      $display("[%0d] %0d stage upsets, %0d mismatch cycles", cycle, stage_upset_count, mismatch_cycles);
      if (mismatch_cycles != stage_upset_count) fail("mismatch cycles differ from the upsets");
      for (int w = 0; w < 14; w++) if (stage_hits[w] == 0) fail($sformatf("upset target %0d never hit", w));
    end else if (test_name == "trigger_upset") begin
      upsets  = 1'b1;
      disturb = 1'b0;
      run_phase(255, 1, 6000, 0, 1'b1, 0, 3);
      disturb = 1'b1;
      run_phase(192, 8, 6000, 0, 1'b1, 5, 2);
      run_phase(96, 32, 6000, 200, 1'b0, 10, 2);
    end else begin
      // Long random run across the time base wrap, with one storm phase at
      // W = 1 placed at random so that decisions come at the minimum spacing
      int narrow;
      narrow = below(12);
      for (int p = 0; p < 12; p++) begin
        if (p == narrow) run_phase(96 + below(160), 1, 8000, 0, 1'b1, below(80), below(5));
        else
          run_phase(96 + below(160), 1 + below(32), 8000, 20 + below(300), chance(200), below(80),
                    below(5));
      end
    end

    $display(
        "[%0d] decisions %0d (accepted %0d, no engine %0d, prescaled %0d, dead %0d, policy %0d), two apart %0d, max in flight %0d, upsets %0d, corrected heads %0d",
        cycle, decisions, class_seen[0], class_seen[1], class_seen[2], class_seen[3],
        class_seen[4], two_apart, max_in_flight, upset_count, corrected_heads);
    if (upsets && corrected_heads < 10) fail("upsets never reached a head entry");
    $display("corrected entries counted as they left the queue: %0d", corrected_pops);
    if (upsets && corrected_pops < 5) fail("too few corrected entries left the queue");
    if (two_apart == 0) fail("no decisions two cycles apart");
    // The class and storm checks belong to the traffic tests
    if (test_name == "trigger_latency" || test_name == "trigger_upset" || test_name == "trigger_random" ||
        test_name == "trigger_stage_upset")
      for (int c = 0; c < 5; c++) if (class_seen[c] == 0) fail($sformatf("class %0d never seen", c));
    if (test_name == "trigger_latency" || test_name == "trigger_upset")
      if (max_in_flight < 120) fail($sformatf("storm reached only %0d in flight", max_in_flight));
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
