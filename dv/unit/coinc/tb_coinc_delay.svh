// Delay changes at the tower and tile delay outputs

  // Probe the delayed state of every tower
  wire [TOWER_W-1:0] delayed_probe[NW];

  genvar gd;
  generate
    for (gd = 0; gd < NW; gd++) begin : g_delayed_probe
      assign delayed_probe[gd] = dut.g_tower[gd].state_delayed;
    end
  endgenerate

  // Own history of the delay inputs, the last clear and the last change of each line
  bit [TOWER_W-1:0] dc_tower_hist    [HIST] [NW];
  bit [     NT-1:0] dc_hit_hist      [HIST];
  bit [     NT-1:0] dc_unav_hist     [HIST];
  int               dc_last_clear;
  int               dc_tower_was     [  NW];
  int               dc_tower_change  [  NW];
  int               dc_tile_was      [  NT];
  int               dc_tile_change   [  NT];
  int               dc_tower_changes;
  int               dc_tile_changes;
  int               dc_checks;
  int               dc_pattern;

  task automatic delay_ref_reset();
    dc_last_clear = -1;
    dc_tower_changes = 0;
    dc_tile_changes = 0;
    dc_checks = 0;
    dc_pattern = 0;
    for (int w = 0; w < NW; w++) begin
      dc_tower_was[w] = 0;
      dc_tower_change[w] = -1;
    end
    for (int t = 0; t < NT; t++) begin
      dc_tile_was[t] = 0;
      dc_tile_change[t] = -1;
    end
  endtask

  // Compare every delayed output with Td(n) = T(n - d), d being the delay of cycle n.
  // For d > 0 a source at or before the last clear reads as unknown with zero
  // primitives, and a tile as no hit and available.
  task automatic delay_check();
    int n;
    n = cycle;

    // Record the inputs of this cycle
    for (int w = 0; w < NW; w++) begin
      dc_tower_hist[n%HIST][w] = {
        tower_known[w] && (cal_hi[8*w+:8] >= cfg_cal_high),
        tower_known[w] && (cal_lo[8*w+:8] >= cfg_cal_low),
        tkr_y[8*w+:8],
        tkr_x[8*w+:8],
        tower_known[w]
      };
    end
    dc_hit_hist[n%HIST]  = tile_hit;
    dc_unav_hist[n%HIST] = tile_unavail;

    // Check every tower
    for (int w = 0; w < NW; w++) begin
      int d;
      bit [TOWER_W-1:0] expected;
      d = int'(cfg_tower_delay[DW*w+:DW]);
      if (d != dc_tower_was[w]) begin
        dc_tower_changes++;
        dc_tower_change[w] = n;
      end
      if (d == 0) expected = dc_tower_hist[n%HIST][w];
      else if (n - d > dc_last_clear) expected = dc_tower_hist[(n-d)%HIST][w];
      else expected = '0;
      checks++;
      dc_checks++;
      if (delayed_probe[w] !== expected)
        mismatch($sformatf(
                 "tower %0d delayed state %h, expected %h (delay %0d, changed at %0d, last clear %0d)",
                 w,
                 delayed_probe[w],
                 expected,
                 d,
                 dc_tower_change[w],
                 dc_last_clear
                 ));
      if (d != dc_tower_was[w]) dc_tower_was[w] = d;
    end

    // Check every tile
    for (int t = 0; t < NT; t++) begin
      int d;
      bit [1:0] expected;
      d = int'(cfg_tile_delay[DW*t+:DW]);
      if (d != dc_tile_was[t]) begin
        dc_tile_changes++;
        dc_tile_change[t] = n;
        dc_tile_was[t] = d;
      end
      if (d == 0) expected = {dc_unav_hist[n%HIST][t], dc_hit_hist[n%HIST][t]};
      else if (n - d > dc_last_clear)
        expected = {dc_unav_hist[(n-d)%HIST][t], dc_hit_hist[(n-d)%HIST][t]};
      else expected = '0;
      checks++;
      dc_checks++;
      if ({dut.unavail_delayed[t], dut.tile_delayed[t]} !== expected)
        mismatch($sformatf(
                 "tile %0d delayed unavailable and hit %b, expected %b (delay %0d, changed at %0d)",
                 t,
                 {
                   dut.unavail_delayed[t], dut.tile_delayed[t]
                 },
                 expected,
                 d,
                 dc_tile_change[t]
                 ));
    end

    // Note a clear for the cycles that follow
    if (flush || local_rst) dc_last_clear = n;
  endtask

  // Set the inputs of the next cycle from the chosen pattern
  task automatic drive_pattern();
    int n;
    n = cycle + 1;
    for (int w = 0; w < NW; w++) begin
      if (dc_pattern == 0) begin
        set_tower(w, 1, 8'hFF, 8'hFF, 8'hFF, 8'hFF);
      end else begin
        set_tower(w, ((n + w) % 13) != 0, 8'(n * 37 + w), 8'(n * 11 + 5 * w), 8'(n * 3 + w),
                  8'(n * 7 + 9 * w));
      end
    end
    for (int t = 0; t < NT; t++) begin
      if (dc_pattern == 0) begin
        s_tile_hit[t] = 1'b1;
        s_tile_unavail[t] = 1'b1;
      end else begin
        s_tile_hit[t] = ((n * 7 + t) % 5) == 0;
        s_tile_unavail[t] = ((n + 3 * t) % 17) == 0;
      end
    end
  endtask

  task automatic pattern_steps(int count);
    repeat (count) begin
      drive_pattern();
      step();
    end
  endtask

  // Flush inside an inhibit and fill every line past the longest delay
  task automatic flush_and_fill();
    s_flush = 1;
    pattern_steps(1);
    s_flush = 0;
    pattern_steps(`TK_DELAY_MAX + 12);
  endtask

  // Change every line from one delay to another, one tower word a cycle as the
  // copy loads them, and optionally flush at a given offset from the first change
  task automatic change_delays(int from_delay[NW], int to_delay[NW], bit with_flush,
                               int flush_offset);
    for (int w = 0; w < NW; w++) s_tower_delay[w] = from_delay[w];
    for (int t = 0; t < NT; t++) s_tile_delay[t] = from_delay[t%NW];
    flush_and_fill();
    for (int k = -3; k < NW + `TK_DELAY_MAX + 12; k++) begin
      if (k >= 0 && k < NW) begin
        s_tower_delay[k] = to_delay[k];
        for (int t = k; t < NT; t += NW) s_tile_delay[t] = to_delay[k];
      end
      s_flush = with_flush && (k == flush_offset);
      pattern_steps(1);
    end
    s_flush = 0;
  endtask

  task automatic run_delay_change();
    int from_delay[NW] = '{0, 5, 3, 48, 1, 2, 0, 1, 0, 48, 47, 48, 2, 5, 0, 2};
    int to_delay[NW] = '{5, 0, 48, 3, 2, 1, 1, 0, 48, 0, 48, 47, 3, 5, 2, 0};
    int offsets[6] = '{-1, 0, 1, 2, 4, 15};
    bit clear_seen;

    // Hold windows off as the commit sequence does
    s_commit_inhibit = 1;
    steps(3);

    // Change under a constant high state, then under a state that differs every cycle
    for (int p = 0; p < 2; p++) begin
      dc_pattern = p;
      $display("%s: pattern %0d, changes with no clear", test_name, p);
      change_delays(from_delay, to_delay, 0, 0);
      change_delays(to_delay, from_delay, 0, 0);
    end

    // Change next to a flush, in both directions
    dc_pattern = 1;
    foreach (offsets[i]) begin
      $display("%s: changes with a flush at offset %0d", test_name, offsets[i]);
      change_delays(from_delay, to_delay, 1, offsets[i]);
      change_delays(to_delay, from_delay, 1, offsets[i]);
    end

    // Change during a local reset
    $display("%s: changes during a local reset", test_name);
    for (int w = 0; w < NW; w++) s_tower_delay[w] = from_delay[w];
    flush_and_fill();
    s_local_rst = 1;
    s_settle = 1;
    pattern_steps(2);
    for (int w = 0; w < NW; w++) s_tower_delay[w] = to_delay[w];
    pattern_steps(3);
    s_local_rst = 0;
    pattern_steps(`TK_DELAY_MAX + 12);
    s_settle = 0;

    // Draw a new delay for every line in every cycle, with an occasional flush
    $display("%s: a new delay every cycle", test_name);
    clear_seen = 0;
    for (int i = 0; i < 2000; i++) begin
      for (int w = 0; w < NW; w++) s_tower_delay[w] = random_delay();
      for (int t = 0; t < NT; t++) s_tile_delay[t] = random_delay();
      s_flush = chance(10000);
      if (s_flush) clear_seen = 1;
      pattern_steps(1);
    end
    s_flush = 0;

    // Let the lines settle, then release windows with the flush and settle of a commit
    pattern_steps(`TK_DELAY_MAX + 12);
    s_flush = 1;
    pattern_steps(1);
    s_flush = 0;
    pattern_steps(128);
    s_commit_inhibit = 0;
    quiet_inputs();
    idle(100);

    $display("%s: %0d tower and %0d tile delay changes, %0d output checks", test_name,
             dc_tower_changes, dc_tile_changes, dc_checks);
    expect_true(dc_tower_changes > 1000, "too few tower delay changes");
    expect_true(dc_tile_changes > 1000, "too few tile delay changes");
    expect_true(clear_seen, "no flush among the random delay changes");
  endtask
