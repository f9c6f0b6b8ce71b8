// Input conditioner unit testbench

`include "tk_defs.vh"

// The model steps with blocking assignments in clocked processes and starts from declared values,
// which is testbench code only
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */
// Integer indices and counts use only their low bits
/* verilator lint_off UNUSEDSIGNAL */

module tb_input_cond;

  localparam N_TILES = `TK_N_TILES;
  localparam N_RO = 2 * N_TILES;
  localparam GW = `TK_GLITCH_W;
  localparam HW = `TK_HOLDOFF_W;
  localparam MAX_CYCLES = 200000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  reg settle = 1'b0;
  reg [N_RO-1:0] readout = '0;
  reg [N_RO*GW-1:0] cfg_width;
  reg [N_RO*HW-1:0] cfg_holdoff;
  reg [`TK_AB_WIN_W-1:0] cfg_ab_window = `TK_DEF_AB_WINDOW;
  reg cfg_merge_or = 1'b0;
  reg [N_RO-1:0] ro_mask = '0;
  reg flush = 1'b0;

  wire [N_TILES-1:0] tile_hit;
  wire [N_TILES-1:0] tile_unavail;
  wire [N_RO-1:0] ro_pulse;
  wire [N_RO-1:0] ro_level;
  wire heartbeat;
  // Corrected upsets are counted at the top level
  wire tmr_mismatch;

  tk_input_cond #(
      .N_TILES(N_TILES)
  ) dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .local_rst_i    (local_rst),
      .settle_i       (settle),
      .readout_i      (readout),
      .cfg_width_i    (cfg_width),
      .cfg_holdoff_i  (cfg_holdoff),
      .cfg_ab_window_i(cfg_ab_window),
      .cfg_merge_or_i (cfg_merge_or),
      .ro_mask_i      (ro_mask),
      .flush_i        (flush),
      .tile_hit_o     (tile_hit),
      .tile_unavail_o (tile_unavail),
      .ro_pulse_o     (ro_pulse),
      .ro_level_o     (ro_level),
      .heartbeat_o    (heartbeat),
      .tmr_mismatch_o (tmr_mismatch)
  );

  always #5 clk = ~clk;

  // Seeded generator
  reg [63:0] rng_state;
  function automatic [31:0] rnd(input integer bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    rnd = (bound <= 0) ? 32'd0 : 32'(rng_state[62:31] % 32'(bound));
  endfunction

  function automatic integer width_of(input integer r);
    return integer'(cfg_width[GW*r+:GW]);
  endfunction
  function automatic integer holdoff_of(input integer r);
    return integer'(cfg_holdoff[HW*r+:HW]);
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model, from the Input conditioner section of the interface specification
  // ---------------------------------------------------------------------------------------------
  integer cur = 0;
  always @(posedge clk) cur <= rst_n ? cur + 1 : 0;

  reg [N_RO-1:0] m_meta = '0;
  reg [N_RO-1:0] m_s = '0;
  reg [N_RO-1:0] m_p = '0;
  integer m_run[N_RO];
  integer m_hold[N_RO];
  integer m_win[N_RO];
  reg [N_TILES-1:0] m_h = '0;
  reg [N_TILES-1:0] m_u = '0;

  reg [N_RO-1:0] pulse_log[0:MAX_CYCLES];
  reg [N_TILES-1:0] hit_log[0:MAX_CYCLES];
  reg [N_TILES-1:0] unavail_log[0:MAX_CYCLES];

  integer errors = 0;
  integer n_pulses = 0, n_hits = 0, n_and_hits = 0, n_or_hits = 0, n_single_hits = 0, n_lost = 0;
  integer last_hb = 0;
  integer n_beats = 0;
  bit beat_expected = 1'b1;
  integer n_local_resets = 0;

  task automatic model_clear();
    integer r;
    for (r = 0; r < N_RO; r++) begin
      m_run[r]  = 0;
      m_hold[r] = 0;
      m_win[r]  = 0;
    end
    m_meta = '0;
    m_s = '0;
    m_p = '0;
    m_h = '0;
  endtask

  task automatic model_step();
    reg [N_RO-1:0] fire;
    reg [N_TILES-1:0] hit;
    reg pa, pb, ma, mb, ra, rb;
    integer r, t, a;
    a = integer'(cfg_ab_window);

    // Glitch filter and holdoff
    for (r = 0; r < N_RO; r++) begin
      fire[r] = m_s[r] && (m_run[r] + 1 == width_of(r)) && (m_hold[r] == 0);
      if (m_s[r] && (m_run[r] + 1 == width_of(r)) && m_hold[r] != 0) n_lost++;
    end

    // A/B merge on the pulses of this cycle
    for (t = 0; t < N_TILES; t++) begin
      pa = m_p[2*t];
      pb = m_p[2*t+1];
      ma = ro_mask[2*t];
      mb = ro_mask[2*t+1];
      if (ma && mb) hit[t] = 0;
      else if (ma) hit[t] = pb;
      else if (mb) hit[t] = pa;
      else if (cfg_merge_or) hit[t] = pa || pb;
      else begin
        ra = pa || m_win[2*t] != 0;
        rb = pb || m_win[2*t+1] != 0;
        hit[t] = ra && rb && (pa || pb);
      end
      if (hit[t]) begin
        n_hits++;
        if (ma || mb) n_single_hits++;
        else if (cfg_merge_or) n_or_hits++;
        else n_and_hits++;
      end
      // Masked readouts take no part in the windows
      for (r = 2 * t; r < 2 * t + 2; r++) begin
        if (flush || hit[t]) m_win[r] = 0;
        else if (m_p[r] && !ro_mask[r]) m_win[r] = (a > 0) ? a - 1 : 0;
        else if (m_win[r] > 0) m_win[r] = m_win[r] - 1;
      end
      m_u[t] = ma && mb;
    end

    for (r = 0; r < N_RO; r++) begin
      if (fire[r]) n_pulses++;
      m_run[r]  = m_s[r] ? ((m_run[r] < 15) ? m_run[r] + 1 : 15) : 0;
      m_hold[r] = fire[r] ? holdoff_of(r) : ((m_hold[r] > 0) ? m_hold[r] - 1 : 0);
    end
    m_p = fire;
    m_h = hit;
    m_s = m_meta;
    m_meta = readout;
    if (local_rst) model_clear();
  endtask

  // Compare during each cycle, then step the model
  always @(posedge clk) begin
    if (rst_n) begin
      pulse_log[cur] = ro_pulse;
      hit_log[cur] = tile_hit;
      unavail_log[cur] = tile_unavail;
      if (ro_level !== m_s || ro_pulse !== m_p || tile_hit !== m_h || tile_unavail !== (m_u | {N_TILES{settle}})) begin
        errors++;
        if (errors <= 10)
          $display(
              "[%0d] MISMATCH level %h/%h pulse %h/%h hit %h/%h unavail %h/%h",
              cur,
              ro_level,
              m_s,
              ro_pulse,
              m_p,
              tile_hit,
              m_h,
              tile_unavail,
              m_u | {N_TILES{settle}}
          );
      end
      if (heartbeat || local_rst || !beat_expected) last_hb = cur;
      if (heartbeat) n_beats++;
      if (cur - last_hb > 64 && !local_rst) begin
        errors++;
        $display("[%0d] heartbeat missing", cur);
        last_hb = cur;
      end
      model_step();
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  task automatic tick();
    @(posedge clk);
  endtask

  task automatic wait_cycles(input integer n);
    repeat (n) tick();
  endtask

  string test_name;

  task automatic fail_now(input string why);
    $display("FAIL %s: %s", test_name, why);
    $stop;
  endtask

  task automatic expect_true(input bit cond, input string why);
    if (!cond) begin
      errors++;
      $display("[%0d] CHECK FAILED: %s", cur, why);
    end
  endtask

  function automatic integer count_pulses(input integer r, input integer from, input integer to);
    integer c, n;
    n = 0;
    for (c = from; c <= to; c++) if (pulse_log[c][r]) n++;
    return n;
  endfunction

  function automatic integer count_hits(input integer t, input integer from, input integer to);
    integer c, n;
    n = 0;
    for (c = from; c <= to; c++) if (hit_log[c][t]) n++;
    return n;
  endfunction

  function automatic integer first_pulse(input integer r, input integer from, input integer to);
    integer c;
    for (c = from; c <= to; c++) if (pulse_log[c][r]) return c;
    return -1;
  endfunction

  // Drive readout r high for n cycles from the next cycle, return the first high cycle
  task automatic high_for(input integer r, input integer n, output integer m);
    m = cur + 1;
    readout[r] <= 1'b1;
    wait_cycles(n);
    readout[r] <= 1'b0;
    tick();
  endtask

  // Pulse both readouts of a tile, B starting gap cycles after A, each high for w cycles
  task automatic pulse_pair(input integer t, input integer gap, input integer w, output integer m);
    integer c;
    m = cur + 1;
    for (c = 0; c < gap + w + 1; c++) begin
      readout[2*t]   <= (c < w);
      readout[2*t+1] <= (c >= gap && c < gap + w);
      tick();
    end
  endtask

  // Set the width of a readout for the cycle that starts at the next edge
  task automatic width_at(input integer r, input integer cycle, input integer w);
    while (cur + 1 < cycle) tick();
    cfg_width[GW*r+:GW] <= GW'(w);
  endtask

  // Raise or lower the width of readout r while it is held high from cycle m, by up to
  // three steps in consecutive cycles from the first fire on, and return the pulses
  task automatic width_steps(input integer r, input integer start_width, input integer count,
                             input integer step0, input integer step1, input integer step2,
                             output integer pulses, output integer first);
    integer k, w;
    integer steps[3];
    steps[0] = step0;
    steps[1] = step1;
    steps[2] = step2;
    cfg_width[GW*r+:GW] <= GW'(start_width);
    tick();
    m = cur + 1;
    readout[r] <= 1'b1;

    // The first fire is in m + w + 1, and a width in force from the cycle after it
    // decides the next one
    w = start_width;
    for (k = 0; k < count; k++) begin
      w = w + steps[k];
      width_at(r, m + start_width + 2 + k, w);
    end
    wait_cycles(40);
    readout[r] <= 1'b0;
    wait_cycles(20);
    pulses = count_pulses(r, m, cur - 1);
    first  = first_pulse(r, m, cur - 1);
  endtask

  function automatic [N_RO*GW-1:0] all_widths(input integer w);
    integer r;
    for (r = 0; r < N_RO; r++) all_widths[GW*r+:GW] = GW'(w);
  endfunction
  function automatic [N_RO*HW-1:0] all_holdoffs(input integer h);
    integer r;
    for (r = 0; r < N_RO; r++) all_holdoffs[HW*r+:HW] = HW'(h);
  endfunction

  integer seed;
  integer m, m2, i, j, k, r, gap;

  // Widths raised and lowered during a high run, with the A/B merge in OR mode
  task automatic width_changes();
    integer pulses, first, rise;
    cfg_width = all_widths(2);
    cfg_holdoff = all_holdoffs(0);
    cfg_merge_or <= 1'b1;
    tick();

    $display("[%0d] width 2 raised to 3 in the cycle after the first fire", cur);
    width_steps(0, 2, 1, 1, 0, 0, pulses, first);
    expect_true(pulses == 2 && first == m + 4 && pulse_log[m+5][0], "width 2 to 3: pulses in m + 4 and m + 5");
    expect_true(hit_log[m+5][0] && hit_log[m+6][0], "width 2 to 3: tile hits in m + 5 and m + 6");

    $display("[%0d] width raised by one in three cycles in a row", cur);
    width_steps(2, 2, 3, 1, 1, 1, pulses, first);
    expect_true(pulses == 4 && count_pulses(2, m + 4, m + 7) == 4, "width 2 to 5: four pulses in a row");

    $display("[%0d] width raised by two", cur);
    width_steps(4, 2, 1, 2, 0, 0, pulses, first);
    expect_true(pulses == 2 && pulse_log[m+4][4] && !pulse_log[m+5][4] && pulse_log[m+6][4],
                "width 2 to 4: pulses in m + 4 and m + 6");

    $display("[%0d] width raised by one and lowered again", cur);
    width_steps(6, 3, 2, 1, -2, 0, pulses, first);
    expect_true(pulses == 2 && first == m + 5 && pulse_log[m+6][6], "width 3 to 4 to 2: two pulses");

    $display("[%0d] width lowered below the run", cur);
    width_steps(8, 4, 1, -3, 0, 0, pulses, first);
    expect_true(pulses == 1 && first == m + 6, "width 4 to 1: one pulse");

    $display("[%0d] width raised by one inside the holdoff", cur);
    cfg_holdoff[HW*10+:HW] <= 6'd1;
    width_steps(10, 2, 1, 1, 0, 0, pulses, first);
    expect_true(pulses == 1 && first == m + 4, "holdoff 1: the second fire is lost");

    $display("[%0d] both readouts of a tile, B raised one cycle later", cur);
    cfg_width[GW*13+:GW] <= GW'(2);
    tick();
    m = cur + 1;
    readout[12] <= 1'b1;
    readout[13] <= 1'b1;
    width_at(12, m + 4, 3);
    width_at(13, m + 5, 3);
    wait_cycles(30);
    readout[13:12] <= 2'b00;
    wait_cycles(20);
    expect_true(count_pulses(12, m, cur - 1) == 2 && count_pulses(13, m, cur - 1) == 1,
                "A raised in time fires twice, B raised late fires once");
    expect_true(count_hits(6, m, cur - 1) == 2, "OR merge: two tile hits");

    // Random widths on lines held high, mostly raised by one, so that fires follow in a row
    $display("[%0d] random width changes on high lines", cur);
    m2 = cur + 1;
    for (i = 0; i < 4000; i++) begin
      for (r = 0; r < N_RO; r++) begin
        if (rnd(40) == 0) readout[r] <= ~readout[r];
        if (rnd(12) == 0) cfg_width[GW*r+:GW] <= GW'(1 + rnd(8));
        else if (rnd(3) == 0 && width_of(r) < 15) cfg_width[GW*r+:GW] <= GW'(width_of(r) + 1);
        if (rnd(6) == 0) cfg_holdoff[HW*r+:HW] <= HW'(rnd(3));
      end
      tick();
    end
    readout <= '0;
    wait_cycles(40);

    // Count the cycles with a pulse that follows one of the same readout
    rise = 0;
    for (i = m2 + 1; i < cur; i++) if ((pulse_log[i] & pulse_log[i-1]) != '0) rise++;
    $display("[%0d] cycles with back-to-back pulses in random traffic: %0d", cur, rise);
    expect_true(rise > 10, "random traffic gives back-to-back pulses");
    cfg_merge_or <= 1'b0;
    cfg_width = all_widths(integer'(`TK_DEF_GLITCH));
    cfg_holdoff = all_holdoffs(integer'(`TK_DEF_HOLDOFF));
    tick();
  endtask

  initial begin
    if (!$value$plusargs("test=%s", test_name)) test_name = "input_cond";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed);
    $display("input_cond: seed %0d, %0d tiles", seed, N_TILES);
    cfg_width   = all_widths(integer'(`TK_DEF_GLITCH));
    cfg_holdoff = all_holdoffs(integer'(`TK_DEF_HOLDOFF));
    model_clear();
    wait_cycles(5);
    rst_n <= 1'b1;
    wait_cycles(10);

    if (test_name == "input_cond_width") begin
      width_changes();
      if (errors != 0) fail_now($sformatf("%0d mismatches", errors));
      $display("PASS %s", test_name);
      $finish;
    end

    // Glitch widths 1 and 15: a line high during m for w cycles pulses during m + w + 2
    $display("[%0d] glitch widths 1 and 15", cur);
    cfg_width[GW*0+:GW] <= 4'd1;
    cfg_width[GW*2+:GW] <= 4'd15;
    tick();
    high_for(0, 1, m);
    wait_cycles(10);
    expect_true(first_pulse(0, m, cur - 1) == m + 3 && count_pulses(0, m, cur - 1) == 1,
                "width 1: pulse at m + 3");
    high_for(2, 14, m);
    wait_cycles(20);
    expect_true(count_pulses(2, m, cur - 1) == 0, "width 15: 14 cycles give no pulse");
    high_for(2, 15, m);
    wait_cycles(20);
    expect_true(first_pulse(2, m, cur - 1) == m + 17 && count_pulses(2, m, cur - 1) == 1,
                "width 15: pulse at m + 17");

    // Holdoff 0 and 63
    $display("[%0d] holdoff 0 and 63", cur);
    cfg_holdoff[HW*4+:HW] <= 6'd0;
    cfg_holdoff[HW*6+:HW] <= 6'd63;
    tick();
    m2 = cur + 1;
    for (i = 0; i < 5; i++) begin
      high_for(4, 2, m);
    end
    wait_cycles(10);
    expect_true(count_pulses(4, m2, cur - 1) == 5, "holdoff 0: every pulse passes");
    // First fire at f = m + w + 1, a fire at f + 63 is lost and one at f + 64 passes
    high_for(6, 2, m);
    m2 = m + 3;
    wait_cycles(m2 + 63 - 3 - 1 - cur);
    high_for(6, 2, m);
    wait_cycles(10);
    expect_true(count_pulses(6, m2, cur - 1) == 1, "holdoff 63: fire 63 cycles later is lost");
    high_for(6, 2, m);
    m2 = m + 3;
    wait_cycles(m2 + 64 - 3 - 1 - cur);
    high_for(6, 2, m);
    wait_cycles(10);
    expect_true(count_pulses(6, m2, cur - 1) == 2 && first_pulse(6, m2 + 2, cur - 1) == m2 + 65,
                "holdoff 63: fire 64 cycles later passes");

    // Stuck line gives one pulse
    $display("[%0d] stuck line", cur);
    for (k = 1; k <= 15; k += 7) begin
      cfg_width[GW*8+:GW]   <= GW'(k);
      cfg_holdoff[HW*8+:HW] <= 6'd0;
      tick();
      high_for(8, 1000, m);
      wait_cycles(5);
      expect_true(count_pulses(8, m, cur - 1) == 1, $sformatf("stuck line, width %0d: one pulse", k
                  ));
    end

    // AND merge at the window limits
    $display("[%0d] AND merge at the window limits", cur);
    cfg_width   = all_widths(2);
    cfg_holdoff = all_holdoffs(0);
    for (k = 1; k <= 15; k += 1) begin
      if (k != 1 && k != 4 && k != 15) continue;
      cfg_ab_window <= 4'(k);
      tick();
      for (gap = k - 1; gap <= k; gap++) begin
        pulse_pair(10, gap, 2, m);
        wait_cycles(20);
        expect_true(count_hits(10, m, cur - 1) == ((gap < k) ? 1 : 0), $sformatf(
                    "AND a=%0d gap %0d", k, gap));
        if (gap < k)
          expect_true(hit_log[m+2+gap+2+1][10], $sformatf(
                      "AND a=%0d gap %0d: hit in the cycle after B's pulse", k, gap));
        // Swap the order
        pulse_pair(11, 0, 2, m);
        wait_cycles(20);
      end
    end
    cfg_ab_window <= `TK_DEF_AB_WINDOW;

    // OR merge: every pulse hits
    $display("[%0d] OR merge", cur);
    cfg_merge_or <= 1'b1;
    tick();
    pulse_pair(12, 3, 2, m);
    wait_cycles(20);
    expect_true(count_hits(12, m, cur - 1) == 2, "OR: both pulses hit");
    high_for(24, 2, m);
    wait_cycles(10);
    expect_true(count_hits(12, m, cur - 1) == 1 && hit_log[m+5][12],
                "OR: one readout hits at m + w + 3");
    cfg_merge_or <= 1'b0;
    tick();

    // Readout A dead, B chattering: no hit in AND mode, then B alone once A is masked
    $display("[%0d] A dead while B chatters", cur);
    m2 = cur + 1;
    for (i = 0; i < 200; i++) begin
      readout[2*20+1] <= 1'(rnd(2));
      tick();
    end
    readout[2*20+1] <= 1'b0;
    wait_cycles(10);
    expect_true(count_pulses(2 * 20 + 1, m2, cur - 1) > 10 && count_hits(20, m2, cur - 1) == 0,
                "A dead, AND mode: B alone never hits");
    ro_mask[2*20] <= 1'b1;
    tick();
    m2 = cur + 1;
    for (i = 0; i < 200; i++) begin
      readout[2*20+1] <= 1'(rnd(2));
      readout[2*20]   <= 1'(rnd(2));
      tick();
    end
    readout[2*20+1] <= 1'b0;
    readout[2*20]   <= 1'b0;
    wait_cycles(10);
    expect_true(count_hits(20, m2 + 1, cur - 1) == count_pulses(2 * 20 + 1, m2, cur - 2
                ) && count_hits(20, m2, cur - 1) > 10, "A masked: the tile follows B");
    expect_true(!unavail_log[cur-1][20], "one readout masked: tile available");

    // Both masked: unavailable and never a hit
    $display("[%0d] both readouts masked", cur);
    ro_mask[2*20+1] <= 1'b1;
    tick();
    m2 = cur + 1;
    for (i = 0; i < 100; i++) begin
      readout[2*20+1] <= 1'(rnd(2));
      readout[2*20]   <= 1'(rnd(2));
      tick();
    end
    readout[2*20+1:2*20] <= 2'b00;
    wait_cycles(10);
    expect_true(count_hits(20, m2, cur - 1) == 0 && unavail_log[m2+1][20] && unavail_log[cur-1][20],
                "both masked: unavailable, no hit");
    ro_mask <= '0;
    tick();

    // Local reset in mid-traffic, then settle
    $display("[%0d] local reset and settle", cur);
    for (i = 0; i < 40; i++) begin
      readout <= {6{32'(rnd(32'hFFFF_FFFF))}};
      tick();
    end
    local_rst <= 1'b1;
    settle <= 1'b1;
    m2 = cur + 1;
    for (i = 0; i < `TK_LOCAL_RST_CYCLES; i++) begin
      readout <= {6{32'(rnd(32'hFFFF_FFFF))}};
      tick();
    end
    local_rst <= 1'b0;
    for (i = 0; i < `TK_SETTLE; i++) begin
      readout <= {6{32'(rnd(32'hFFFF_FFFF))}};
      tick();
    end
    settle  <= 1'b0;
    readout <= '0;
    tick();
    for (i = m2; i < cur; i++)
    if (tile_unavail !== '1 && unavail_log[i] !== '1) expect_true(0, "unavailable while settling");
    expect_true(hit_log[m2+1] == '0 && pulse_log[m2+1] == '0, "local reset clears pulses and hits");
    wait_cycles(3);
    expect_true(unavail_log[cur-1] == '0, "available after settle");

    // Step ring without its token: the beat stops until the local reset
    $display("[%0d] stuck step ring", cur);
    beat_expected = 1'b0;
    tick();
    #1;
    force dut.u_ring.copy0_reg = '0;
    force dut.u_ring.copy1_reg = '0;
    force dut.u_ring.copy2_reg = '0;
    tick();
    #1;
    release dut.u_ring.copy0_reg;
    release dut.u_ring.copy1_reg;
    release dut.u_ring.copy2_reg;
    tick();
    m = n_beats;
    for (i = 0; i < 300; i++) begin
      readout <= {6{32'(rnd(32'hFFFF_FFFF))}};
      tick();
    end
    expect_true(n_beats == m, "no beat while the ring has no token");
    local_rst <= 1'b1;
    settle <= 1'b1;
    for (i = 0; i < `TK_LOCAL_RST_CYCLES; i++) tick();
    local_rst <= 1'b0;
    m = n_beats;
    m2 = cur;
    for (i = 0; i < `TK_SETTLE; i++) tick();
    settle  <= 1'b0;
    readout <= '0;
    tick();
    beat_expected = 1'b1;
    expect_true(n_beats - m >= `TK_SETTLE / 16 - 1 && n_beats - m <= `TK_SETTLE / 16, $sformatf(
                "%0d beats in %0d cycles after the local reset", n_beats - m, cur - m2));
    wait_cycles(10);

    // Seeded random traffic with configuration changes between bursts
    $display("[%0d] random traffic", cur);
    for (j = 0; j < 40; j++) begin
      for (r = 0; r < N_RO; r++) begin
        cfg_width[GW*r+:GW] <= GW'(1 + rnd(15));
        cfg_holdoff[HW*r+:HW] <= HW'(rnd(3) == 0 ? rnd(64) : rnd(6));
        ro_mask[r] <= (rnd(8) == 0);
      end
      cfg_ab_window <= 4'(1 + rnd(15));
      cfg_merge_or  <= (rnd(3) == 0);
      tick();
      k = rnd(6);
      m = -1000;
      for (i = 0; i < 1000; i++) begin
        for (r = 0; r < N_RO; r++) begin
          // Dark pulses, chatter and stuck lines
          if (r % 17 == j % 17) readout[r] <= 1'b1;
          else if (rnd(k + 2) == 0) readout[r] <= ~readout[r];
        end
        flush <= (rnd(200) == 0);
        if (rnd(3000) == 0 && !settle && i < 800) begin
          local_rst <= 1'b1;
          settle <= 1'b1;
          m = i;
          n_local_resets++;
        end
        if (settle && i == m + `TK_LOCAL_RST_CYCLES) local_rst <= 1'b0;
        if (settle && i == m + `TK_LOCAL_RST_CYCLES + `TK_SETTLE) settle <= 1'b0;
        tick();
      end
      flush <= 1'b0;
      local_rst <= 1'b0;
      settle <= 1'b0;
      readout <= '0;
      wait_cycles(80);
    end

    $display(
        "[%0d] coverage: pulses %0d, lost in holdoff %0d, hits %0d (AND %0d, OR %0d, single %0d), local resets %0d",
        cur, n_pulses, n_lost, n_hits, n_and_hits, n_or_hits, n_single_hits, n_local_resets);
    if (n_and_hits < 100 || n_or_hits < 100 || n_single_hits < 50 || n_lost < 30 || n_local_resets < 3)
      fail_now("random traffic did not reach every case");
    if (errors != 0) fail_now($sformatf("%0d mismatches", errors));
    $display("PASS input_cond");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * MAX_CYCLES);
    $display("FAIL %s: watchdog at %0d cycles", test_name, MAX_CYCLES);
    $stop;
  end

endmodule
