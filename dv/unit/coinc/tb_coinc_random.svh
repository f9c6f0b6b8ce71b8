// Seeded random traffic against the reference

  int tower_phase[NW];
  int unavail_burst_left;
  int inhibit_burst_left;
  int particle_rate;

  // Pick a delay, mostly at the ends of the range
  function automatic int random_delay();
    case (rnd() % 4)
      0: return 0;
      1: return 48;
      default: return rnd_range(0, 48);
    endcase
  endfunction

  function automatic int random_length();
    case (rnd() % 4)
      0: return 1;
      1: return 32;
      default: return rnd_range(1, 32);
    endcase
  endfunction

  // Draw a whole configuration
  task automatic random_config();
    for (int t = 0; t < NT; t++) s_tile_delay[t] = random_delay();
    for (int w = 0; w < NW; w++) s_tower_delay[w] = random_delay();
    for (int i = 0; i < NT * NW; i++) s_veto_map[i] = chance(80000);
    for (int t = 0; t < NT; t++) s_veto_map[t*NW+(t%NW)] = 1'b1;
    s_window = random_length();
    s_acd = random_length();
    s_tkr = random_length();
    s_cal = random_length();
    s_cal_low = rnd_range(0, 255);
    s_cal_high = rnd_range(0, 255);
    s_opener_en = rnd_range(1, 63);
    s_period = chance(500000) ? 0 : rnd_range(1, 300);
    s_pattern_mask = '0;
    if (chance(500000)) begin
      s_pattern_mask[rnd() % NW] = 1'b1;
      s_pattern_mask[rnd() % NW] = 1'b1;
    end
    particle_rate = rnd_range(500, 20000);
    $display("%s: config W %0d ACD %0d TKR %0d CAL %0d openers %h period %0d", test_name, s_window, s_acd,
             s_tkr, s_cal, s_opener_en, s_period);
  endtask

  // Update the background traffic for the next cycle
  task automatic background();
    s_tile_hit = '0;
    for (int t = 0; t < NT; t++) if (chance(3000)) s_tile_hit[t] = 1'b1;

    // Particles: a tower frame with a track and a few tiles at once
    if (chance(particle_rate)) begin
      int w;
      w = rnd() % NW;
      s_tile_hit[w] = chance(500000);
      s_tile_hit[(w+NW)%NT] = chance(300000);
    end

    // Unavailable tiles, single and in bursts like a conditioner reset
    for (int t = 0; t < NT; t++) if (chance(100)) s_tile_unavail[t] = ~s_tile_unavail[t];
    if (unavail_burst_left > 0) begin
      unavail_burst_left--;
      if (unavail_burst_left == 0) s_tile_unavail = '0;
    end else if (chance(200)) begin
      unavail_burst_left = rnd_range(1, 60);
      s_tile_unavail = '1;
    end

    // Tower frames at each link's own phase
    for (int w = 0; w < NW; w++) begin
      if ((cycle + 1) % 8 == tower_phase[w]) begin
        if (chance(100000)) begin
          set_tower(w, 0, 0, 0, 0, 0);
        end else if (chance(particle_rate * 8)) begin
          int layer;
          bit [7:0] bits;
          layer = rnd_range(0, 5);
          bits = 8'h07 << layer;
          set_tower(w, 1, bits | 8'(rnd() & rnd()), bits | 8'(rnd() & rnd()), 8'(rnd()), 8'(rnd()));
        end else begin
          set_tower(w, 1, 8'(rnd() & rnd() & rnd()), 8'(rnd() & rnd() & rnd()), 8'(rnd() % 64), 8'(rnd() % 64));
        end
      end
    end

    // Link group reset: a tower may change state off its frame slot
    if (chance(300)) set_tower(rnd() % NW, 0, 0, 0, 0, 0);

    // Other units' inhibits and the flywheel flag
    if (inhibit_burst_left > 0) begin
      inhibit_burst_left--;
      if (inhibit_burst_left == 0) s_unit_inhibit_extra = 0;
    end else if (chance(300)) begin
      inhibit_burst_left = rnd_range(1, 200);
      s_unit_inhibit_extra = 1;
    end
    if (chance(2000)) s_flywheel = ~s_flywheel;
  endtask

  // Local reset of this unit in mid-traffic
  task automatic random_local_reset();
    s_settle = 1;
    s_local_rst = 1;
    steps(16);
    s_local_rst = 0;
    steps(128);
    s_settle = 0;
  endtask

  task automatic run_random();
    int seed_base;
    seed_base = int'(rng_state[31:0]);
    for (int segment = 0; segment < 3; segment++) begin
      rng_state = 64'hD1B5_4A32_D192_ED03 ^ 64'(seed_base + segment * 7919);
      $display("%s: segment %0d", test_name, segment);
      for (int w = 0; w < NW; w++) tower_phase[w] = rnd() % 8;
      unavail_burst_left = 0;
      inhibit_burst_left = 0;
      particle_rate = 5000;
      random_background = 1;
      commit_begin();
      random_config();
      commit_end();
      for (int block = 0; block < 60; block++) begin
        int action;
        steps(rnd_range(200, 1200));
        action = rnd() % 10;
        if (action == 0) begin
          commit_begin();
          random_config();
          commit_end();
        end else if (action == 1) begin
          random_local_reset();
        end else if (action == 2) begin
          // Local reset in an open window
          while (!window_busy) step();
          steps(rnd_range(0, 3));
          random_local_reset();
        end
      end
      random_background = 0;
      quiet_inputs();
      idle(200);
    end
  endtask
