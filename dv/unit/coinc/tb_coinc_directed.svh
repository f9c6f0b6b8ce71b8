// Directed cases of the coincidence unit

  // Check that exactly one event followed a given cycle, with its t0
  task automatic expect_one_event(int from_cycle, int t0_cycle, string what);
    int idx;
    expect_true(events_since(from_cycle) == 1,
                $sformatf("%s: %0d events, expected 1", what, events_since(from_cycle)));
    idx = first_event_since(from_cycle);
    if (idx >= 0) begin
      expect_true(events[idx].t0 == stamp_of(t0_cycle),
                  $sformatf("%s: t0 %0d, expected %0d", what, events[idx].t0, stamp_of(t0_cycle)));
    end
  endtask

  function automatic bit [SUM_W-1:0] summary_since(int from_cycle);
    int idx;
    idx = first_event_since(from_cycle);
    return (idx >= 0) ? events[idx].summary : '0;
  endfunction

  // Every tile at delays 0 and 48, and tiles with their own delays
  task automatic test_tile_delays();
    int delays[5] = '{0, 48, 1, 2, 31};
    $display("%s: tile delays", test_name);
    foreach (delays[k]) begin
      commit_begin();
      for (int t = 0; t < NT; t++) s_tile_delay[t] = delays[k];
      s_opener_en = 6'h08;
      s_window = 4;
      s_acd = 3;
      commit_end();
      for (int t = 0; t < NT; t++) begin
        int start;
        start = cycle;
        hit_tile(t);
        idle(delays[k] + 12);
        expect_one_event(start, start + 1 + delays[k] + 2, $sformatf("tile %0d delay %0d", t, delays[k]));
      end
    end

    // Give every tile its own delay
    commit_begin();
    for (int t = 0; t < NT; t++) s_tile_delay[t] = (t * 7) % 49;
    commit_end();
    for (int t = 0; t < NT; t++) begin
      int start;
      start = cycle;
      hit_tile(t);
      idle(s_tile_delay[t] + 12);
      expect_one_event(start, start + 1 + s_tile_delay[t] + 2, $sformatf("tile %0d own delay", t));
    end
  endtask

  // Every tower and source at delays 0 and 48
  task automatic test_tower_delays();
    int delays[5] = '{0, 48, 1, 2, 9};
    $display("%s: tower delays", test_name);
    foreach (delays[k]) begin
      commit_begin();
      for (int t = 0; t < NT; t++) s_tile_delay[t] = 0;
      for (int w = 0; w < NW; w++) s_tower_delay[w] = delays[k];
      s_opener_en = 6'h07;
      s_window = 4;
      s_tkr = 2;
      s_cal = 5;
      clear_towers();
      commit_end();
      for (int w = 0; w < NW; w++) begin
        for (int source = 0; source < 3; source++) begin
          int start;
          bit [SUM_W-1:0] summary;
          start = cycle;
          case (source)
            0: set_tower(w, 1, 8'h1C, 8'h1C, 0, 0);
            1: set_tower(w, 1, 0, 0, 8'd16, 0);
            default: set_tower(w, 1, 0, 0, 0, 8'd128);
          endcase
          steps(8);
          set_tower(w, 1, 0, 0, 0, 0);
          idle(delays[k] + 16);
          expect_one_event(start, start + 1 + delays[k] + 2,
                           $sformatf("tower %0d source %0d delay %0d", w, source, delays[k]));
          summary = summary_since(start);
          expect_true(summary[`TK_SUM_TRACK] == (source == 0), "track bit");
          expect_true(summary[`TK_SUM_CAL_LOW] == (source == 1), "cal low bit");
          expect_true(summary[`TK_SUM_CAL_HIGH] == (source == 2), "cal high bit");
        end
      end
    end

    // Thresholds just below do not fire
    for (int w = 0; w < NW; w++) begin
      int start;
      start = cycle;
      set_tower(w, 1, 8'h0B, 8'h0B, 8'd15, 8'd127);
      steps(8);
      set_tower(w, 1, 0, 0, 0, 0);
      idle(64);
      expect_true(events_since(start) == 0, $sformatf("tower %0d below threshold opened a window", w));
    end
  endtask

  // One particle per tower gives one window for every window and stretch length
  task automatic test_one_window_per_particle();
    $display("%s: window and stretch sweep", test_name);
    commit_begin();
    for (int w = 0; w < NW; w++) s_tower_delay[w] = 0;
    s_opener_en = 6'h07;
    clear_towers();
    commit_end();
    for (int win = 1; win <= 32; win++) begin
      for (int stretch = 1; stretch <= 32; stretch++) begin
        int start;
        int w;
        bit [SUM_W-1:0] summary;
        w = (win * 32 + stretch) % NW;
        s_window = win;
        s_tkr = stretch;
        s_cal = 33 - stretch;
        s_acd = stretch;
        idle(4);
        start = cycle;
        set_tower(w, 1, 8'hFF, 8'hFF, 8'd200, 8'd200);
        s_tile_hit[w] = 1'b1;
        step();
        s_tile_hit[w] = 1'b0;
        steps(7);
        set_tower(w, 1, 0, 0, 0, 0);
        idle(80);
        expect_one_event(start, start + 3, $sformatf("particle W %0d S %0d", win, stretch));
        summary = summary_since(start);
        expect_true(summary[`TK_SUM_TRACK_VETOED] && !summary[`TK_SUM_TRACK_CLEAR],
                    $sformatf("particle W %0d S %0d not vetoed", win, stretch));
      end
    end
  endtask

  // Openers on every cycle give events W + 1 apart
  task automatic test_opener_storm();
    int windows[4] = '{1, 2, 7, 32};
    $display("%s: openers on every cycle", test_name);
    commit_begin();
    s_opener_en = 6'h08;
    s_acd = 1;
    commit_end();
    foreach (windows[k]) begin
      int start;
      int first;
      s_window = windows[k];
      idle(4);
      start = cycle;
      for (int i = 0; i < 200; i++) begin
        s_tile_hit[0] = (i % 2 == 0);
        s_tile_hit[1] = (i % 2 == 1);
        step();
      end
      s_tile_hit = '0;
      idle(40);
      first = first_event_since(start);
      expect_true(events_since(start) == (200 + windows[k]) / (windows[k] + 1),
                  $sformatf("storm W %0d: %0d events", windows[k], events_since(start)));
      for (int i = first + 1; i < events.size(); i++) begin
        expect_true(((events[i].t0 - events[i-1].t0 + 65536) % 65536) == windows[k] + 1,
                    $sformatf("storm W %0d: events %0d apart", windows[k], events[i].t0 - events[i-1].t0));
      end
    end
  endtask

  // The veto is sampled on the cycle on which the track rises
  task automatic test_veto_sampling();
    int stretches[3] = '{1, 4, 32};
    $display("%s: veto sampling", test_name);
    foreach (stretches[k]) begin
      commit_begin();
      s_opener_en = 6'h01;
      s_window = 8;
      s_acd = stretches[k];
      s_tkr = 4;
      commit_end();
      for (int offset = -stretches[k] - 2; offset <= 3; offset++) begin
        int start;
        int frame_cycle;
        int hit_cycle;
        bit vetoed;
        bit [SUM_W-1:0] summary;
        idle(4);
        start = cycle;
        frame_cycle = start + stretches[k] + 4;
        hit_cycle = frame_cycle + offset;
        while (cycle < frame_cycle + 10) begin
          s_tile_hit[0] = (cycle + 1 == hit_cycle);
          s_tile_hit[1] = (cycle + 1 == frame_cycle);
          if (cycle + 1 == frame_cycle) set_tower(0, 1, 8'h07, 8'h07, 0, 0);
          if (cycle + 1 == frame_cycle + 8) set_tower(0, 1, 0, 0, 0, 0);
          step();
        end
        s_tile_hit = '0;
        idle(60);
        vetoed = (hit_cycle <= frame_cycle) && (hit_cycle > frame_cycle - stretches[k]);
        expect_one_event(start, frame_cycle + 2, $sformatf("veto offset %0d", offset));
        summary = summary_since(start);
        expect_true(summary[`TK_SUM_TRACK_VETOED] == vetoed,
                    $sformatf("veto S %0d offset %0d: vetoed %b", stretches[k], offset,
                              summary[`TK_SUM_TRACK_VETOED]));
        expect_true(summary[`TK_SUM_TRACK_CLEAR] == !vetoed,
                    $sformatf("veto S %0d offset %0d: clear %b", stretches[k], offset,
                              summary[`TK_SUM_TRACK_CLEAR]));
      end
    end
  endtask

  // Unavailable tiles make the veto unknown, and unknown towers propagate
  task automatic test_unknown();
    int tower_delays[2] = '{0, 48};
    $display("%s: unknown veto and unknown tower", test_name);
    commit_begin();
    s_opener_en = 6'h01;
    s_window = 4;
    s_acd = 2;
    s_tkr = 3;
    s_cal = 7;
    commit_end();
    for (int mapped = 0; mapped < 2; mapped++) begin
      int start;
      bit [SUM_W-1:0] summary;
      idle(4);
      start = cycle;
      s_tile_unavail[mapped ? 0 : 1] = 1'b1;
      set_tower(0, 1, 8'h07, 8'h07, 0, 0);
      step();
      s_tile_unavail = '0;
      steps(7);
      set_tower(0, 1, 0, 0, 0, 0);
      idle(40);
      expect_one_event(start, start + 3, "unknown veto");
      summary = summary_since(start);
      expect_true(summary[`TK_SUM_UNKNOWN_VETO] == mapped, $sformatf("unknown veto, mapped %0d", mapped));
      expect_true(summary[`TK_SUM_TRACK_CLEAR] == !mapped, $sformatf("track clear, mapped %0d", mapped));
    end

    // Probe the stretched extent of one unknown frame with one-cycle windows opened by tiles
    foreach (tower_delays[k]) begin
      commit_begin();
      for (int w = 0; w < NW; w++) s_tower_delay[w] = tower_delays[k];
      s_opener_en = 6'h08;
      s_window = 1;
      s_acd = 1;
      clear_towers();
      commit_end();
      for (int probe = 0; probe < 4; probe++) begin
        int start;
        int frame_cycle;
        int first_unknown;
        int last_unknown;
        int t0_cycle;
        bit [SUM_W-1:0] summary;
        idle(60);
        start = cycle;
        frame_cycle = start + 4;
        first_unknown = frame_cycle + tower_delays[k] + 2;
        last_unknown = frame_cycle + 7 + tower_delays[k] + 2 + 7 - 1;
        case (probe)
          0: t0_cycle = first_unknown - 1;
          1: t0_cycle = first_unknown;
          2: t0_cycle = last_unknown;
          default: t0_cycle = last_unknown + 1;
        endcase
        while (cycle < t0_cycle + 4) begin
          if (cycle + 1 == frame_cycle) set_tower(5, 0, 0, 0, 0, 0);
          if (cycle + 1 == frame_cycle + 8) set_tower(5, 1, 0, 0, 0, 0);
          s_tile_hit[9] = (cycle + 1 == t0_cycle - 2);
          step();
        end
        s_tile_hit = '0;
        idle(10);
        expect_one_event(start, t0_cycle, $sformatf("unknown probe %0d", probe));
        summary = summary_since(start);
        expect_true(summary[`TK_SUM_UNKNOWN_TOWER] == (probe == 1 || probe == 2),
                    $sformatf("unknown tower probe %0d delay %0d", probe, tower_delays[k]));
      end
    end
  endtask

  // Inhibited rises open nothing and are not remembered
  task automatic test_inhibit();
    $display("%s: inhibit", test_name);
    commit_begin();
    for (int w = 0; w < NW; w++) s_tower_delay[w] = 0;
    s_opener_en = 6'h08;
    s_window = 4;
    s_acd = 10;
    clear_towers();
    commit_end();
    for (int which = 0; which < 3; which++) begin
      int start;
      idle(20);
      start = cycle;
      hit_tile(4);
      step();
      s_commit_inhibit = (which == 0);
      s_unit_inhibit_extra = (which == 1);
      s_settle = (which == 2);
      step();
      s_commit_inhibit = 0;
      s_unit_inhibit_extra = 0;
      s_settle = 0;
      idle(30);
      expect_true(events_since(start) == 0, $sformatf("inhibit %0d: a window opened", which));
    end

    // Inhibit around but not on the rise
    begin
      int start;
      idle(20);
      start = cycle;
      hit_tile(4);
      s_commit_inhibit = 1;
      step();
      s_commit_inhibit = 0;
      step();
      s_commit_inhibit = 1;
      step();
      s_commit_inhibit = 0;
      idle(30);
      expect_one_event(start, start + 3, "inhibit next to the rise");
    end
  endtask

  // A flush empties the lines and restarts the periodic pulse
  task automatic test_flush();
    int periods[3] = '{40, 57, 1};
    $display("%s: flush", test_name);
    commit_begin();
    for (int t = 0; t < NT; t++) s_tile_delay[t] = 48;
    s_tower_delay[3] = 48;
    s_opener_en = 6'h0F;
    s_window = 4;
    clear_towers();
    commit_end();
    begin
      int start;
      bit seen;
      idle(60);
      start = cycle;
      s_commit_inhibit = 1;
      steps(3);
      hit_tile(7);
      set_tower(3, 1, 8'hFF, 8'hFF, 8'hFF, 8'hFF);
      steps(8);
      set_tower(3, 1, 0, 0, 0, 0);
      steps(12);
      s_flush = 1;
      step();
      s_flush = 0;
      seen = 0;
      for (int i = 0; i < 60; i++) begin
        step();
        if (spike_in[7] || spike_in[NT+NL*3+:NL] != 0 || spike_in[NT+NL*NW+6+:2] != 0) seen = 1;
      end
      expect_true(!seen, "a hit survived the flush");
      steps(70);
      s_commit_inhibit = 0;
      idle(80);
      expect_true(events_since(start) == 0, "a flushed hit opened a window");
      commit_begin();
      s_tower_delay[3] = 0;
      s_opener_en = 6'h08;
      commit_end();
    end

    foreach (periods[k]) begin
      int flush_cycle;
      int first;
      int expected;
      commit_begin();
      for (int t = 0; t < NT; t++) s_tile_delay[t] = 0;
      s_opener_en = 6'h10;
      s_period = periods[k];
      s_window = 4;
      spike_skip_until = cycle + 2;
      step();
      s_flush = 1;
      step();
      flush_cycle = cycle;
      s_flush = 0;
      steps(128);
      s_commit_inhibit = 0;
      steps(4 * periods[k] + 140);
      first = first_event_since(flush_cycle);
      if (periods[k] == 1) begin
        expect_true(first < 0, "a constant periodic level opened a window");
      end else begin
        expected = flush_cycle + ((129 + periods[k] - 1) / periods[k]) * periods[k];
        expect_true(first >= 0, $sformatf("period %0d: no event", periods[k]));
        if (first >= 0) begin
          for (int i = first; i < events.size(); i++) begin
            expect_true(events[i].t0 == stamp_of(expected + (i - first) * periods[k]),
                        $sformatf("period %0d: t0 %0d, expected %0d", periods[k], events[i].t0,
                                  stamp_of(expected + (i - first) * periods[k])));
            expect_true(events[i].summary[`TK_SUM_PERIODIC], "periodic bit");
          end
        end
      end
    end
    commit_begin();
    s_period = 0;
    commit_end();
  endtask

  // A local reset in an open window lets it close on time with the unknown flags
  task automatic test_local_reset();
    int offsets[4] = '{5, 1, 31, 32};
    $display("%s: local reset in an open window", test_name);
    commit_begin();
    s_opener_en = 6'h09;
    s_window = 32;
    s_acd = 2;
    clear_towers();
    commit_end();
    foreach (offsets[k]) begin
      int start;
      int t0_cycle;
      int settle_end;
      bit [SUM_W-1:0] summary;
      idle(10);
      start = cycle;
      t0_cycle = start + 3;
      hit_tile(11);
      steps(1);
      while (cycle < t0_cycle + offsets[k] - 1) step();
      s_local_rst = 1;
      s_settle = 1;
      steps(16);
      s_local_rst = 0;
      steps(128);
      s_settle = 0;
      settle_end = cycle + 1;
      s_tile_hit[12] = 1'b1;
      step();
      s_tile_hit[12] = 1'b0;
      idle(40);
      expect_true(events_since(start) == 2, $sformatf("local reset at +%0d: %0d events", offsets[k],
                                                     events_since(start)));
      expect_true(first_event_since(start) >= 0 && events[first_event_since(start)].t0 == stamp_of(t0_cycle),
                  $sformatf("local reset at +%0d: wrong t0", offsets[k]));
      summary = summary_since(start);
      expect_true(summary[`TK_SUM_UNKNOWN_TOWER] == (offsets[k] < 32),
                  $sformatf("local reset at +%0d: unknown tower %b", offsets[k], summary[`TK_SUM_UNKNOWN_TOWER]));
      expect_true(summary[`TK_SUM_UNKNOWN_VETO] == (offsets[k] < 32),
                  $sformatf("local reset at +%0d: unknown veto %b", offsets[k], summary[`TK_SUM_UNKNOWN_VETO]));
      // The hit in the first cycle after the settle opens a window two cycles later
      begin
        int idx;
        idx = first_event_since(start) + 1;
        if (idx < events.size())
          expect_true(events[idx].t0 == stamp_of(settle_end + 2), "window after the settle");
      end
    end

    // A local reset that starts on the opening cycle stops the window
    begin
      int start;
      idle(10);
      start = cycle;
      hit_tile(11);
      steps(1);
      s_local_rst = 1;
      s_settle = 1;
      steps(16);
      s_local_rst = 0;
      steps(128);
      s_settle = 0;
      idle(40);
      expect_true(events_since(start) == 0, "window opened in a local reset");
    end
  endtask

  // The pattern match needs a track in every masked tower
  task automatic test_pattern();
    $display("%s: pattern", test_name);
    commit_begin();
    s_opener_en = 6'h20;
    s_pattern_mask = '0;
    s_pattern_mask[1] = 1'b1;
    s_pattern_mask[NW-1] = 1'b1;
    s_window = 6;
    s_tkr = 3;
    clear_towers();
    commit_end();
    for (int both = 0; both < 2; both++) begin
      int start;
      idle(10);
      start = cycle;
      set_tower(1, 1, 8'h38, 8'h38, 0, 0);
      if (both) set_tower(NW - 1, 1, 8'hE0, 8'hE0, 0, 0);
      steps(8);
      clear_towers();
      idle(30);
      if (both) expect_one_event(start, start + 3, "pattern");
      else expect_true(events_since(start) == 0, "pattern with one tower");
    end
    commit_begin();
    s_pattern_mask = '0;
    default_config();
    commit_end();
  endtask

  // Window control deposited in an illegal state: no window, no beat until the local reset
  task automatic test_stuck_window();
    int start;
    int beats_before;
    $display("%s: window control stuck", test_name);
    idle(10);
    dut.u_window.u_control.copy0_reg = {1'b1, 5'd1};
    dut.u_window.u_control.copy1_reg = {1'b1, 5'd1};
    dut.u_window.u_control.copy2_reg = {1'b1, 5'd1};
    step();
    beats_before = beats;
    steps(200);
    expect_true(beats == beats_before, $sformatf("%0d beats with the window control illegal",
                                                 beats - beats_before));
    expect_true(!evt_valid && !window_busy, "illegal window control reads idle");
    s_local_rst = 1;
    s_settle = 1;
    steps(16);
    s_local_rst = 0;
    beats_before = beats;
    steps(128);
    s_settle = 0;
    expect_true(beats - beats_before >= 7, $sformatf("%0d beats while settling",
                                                     beats - beats_before));
    idle(40);
    start = cycle;
    hit_tile(11);
    idle(40);
    expect_one_event(start, start + 3, "window after the local reset");
  endtask

  task automatic run_directed();
    test_tile_delays();
    test_tower_delays();
    test_one_window_per_particle();
    test_opener_storm();
    test_veto_sampling();
    test_unknown();
    test_inhibit();
    test_flush();
    test_local_reset();
    test_stuck_window();
    test_pattern();
  endtask
