// Upsets in the tower delays, the window and the periodic pulse during traffic

  typedef enum int {
    UPSET_STAGE,
    UPSET_LINE_AGE,
    UPSET_AGE,
    UPSET_STAMP,
    UPSET_T0,
    UPSET_SUMMARY,
    UPSET_PERIOD,
    UPSET_PULSE_FLAGS,
    UPSET_PULSE_COUNT,
    UPSET_KINDS
  } upset_kind_t;

  localparam STAGES = `TK_DELAY_MAX;
  localparam BEAT_W = 4;
  localparam PERIOD_DECODE_W = `TK_CAL_PERIOD_W + 2;

  string upset_names[UPSET_KINDS] = '{
      "stage",
      "line age",
      "age",
      "stamp",
      "t0",
      "summary",
      "decoded period",
      "pulse flags",
      "pulse count"
  };
  int    upset_kind;
  int    upset_tower;
  int    upset_index;
  int    upset_bit;
  int    upset_copy;
  int    upsets_done                [UPSET_KINDS];
  int    upsets_seen                [UPSET_KINDS];
  bit    mismatch_due;
  event  upset_event;

  // Flip the chosen flop of one tower delay
  genvar gw;
  generate
    for (gw = 0; gw < NW; gw++) begin : g_flip
      always @(upset_event) begin
        if (upset_tower == gw) begin
          case (upset_kind)
            UPSET_STAGE:
            dut.g_tower[gw].u_delay.stage_reg[upset_index][upset_bit] =
                ~dut.g_tower[gw].u_delay.stage_reg[upset_index][upset_bit];
            UPSET_LINE_AGE:
            dut.g_tower[gw].u_delay.age_reg[upset_bit] = ~dut.g_tower[gw].u_delay.age_reg[upset_bit];
            default: ;
          endcase
        end
      end
    end
  endgenerate

  // Flip one copy of the clear age, the beat stamp, a window register or the periodic pulse
  task automatic flip_copy();
    case (upset_kind)
      UPSET_AGE:
      case (upset_copy)
        0: dut.u_age.copy0_reg[upset_bit] = ~dut.u_age.copy0_reg[upset_bit];
        1: dut.u_age.copy1_reg[upset_bit] = ~dut.u_age.copy1_reg[upset_bit];
        default: dut.u_age.copy2_reg[upset_bit] = ~dut.u_age.copy2_reg[upset_bit];
      endcase
      UPSET_T0:
      case (upset_copy)
        0: dut.u_window.u_t0.copy0_reg[upset_bit] = ~dut.u_window.u_t0.copy0_reg[upset_bit];
        1: dut.u_window.u_t0.copy1_reg[upset_bit] = ~dut.u_window.u_t0.copy1_reg[upset_bit];
        default: dut.u_window.u_t0.copy2_reg[upset_bit] = ~dut.u_window.u_t0.copy2_reg[upset_bit];
      endcase
      UPSET_SUMMARY:
      case (upset_copy)
        0: dut.u_window.u_summary.copy0_reg[upset_bit] = ~dut.u_window.u_summary.copy0_reg[upset_bit];
        1: dut.u_window.u_summary.copy1_reg[upset_bit] = ~dut.u_window.u_summary.copy1_reg[upset_bit];
        default:
        dut.u_window.u_summary.copy2_reg[upset_bit] = ~dut.u_window.u_summary.copy2_reg[upset_bit];
      endcase
      UPSET_PERIOD:
      case (upset_copy)
        0: dut.u_cond.u_period.copy0_reg[upset_bit] = ~dut.u_cond.u_period.copy0_reg[upset_bit];
        1: dut.u_cond.u_period.copy1_reg[upset_bit] = ~dut.u_cond.u_period.copy1_reg[upset_bit];
        default: dut.u_cond.u_period.copy2_reg[upset_bit] = ~dut.u_cond.u_period.copy2_reg[upset_bit];
      endcase
      UPSET_PULSE_FLAGS:
      case (upset_copy)
        0: dut.u_cond.u_pulse_flags.copy0_reg[upset_bit] = ~dut.u_cond.u_pulse_flags.copy0_reg[upset_bit];
        1: dut.u_cond.u_pulse_flags.copy1_reg[upset_bit] = ~dut.u_cond.u_pulse_flags.copy1_reg[upset_bit];
        default:
        dut.u_cond.u_pulse_flags.copy2_reg[upset_bit] = ~dut.u_cond.u_pulse_flags.copy2_reg[upset_bit];
      endcase
      UPSET_PULSE_COUNT:
      case (upset_copy)
        0: dut.u_cond.u_pulse_count.copy0_reg[upset_bit] = ~dut.u_cond.u_pulse_count.copy0_reg[upset_bit];
        1: dut.u_cond.u_pulse_count.copy1_reg[upset_bit] = ~dut.u_cond.u_pulse_count.copy1_reg[upset_bit];
        default:
        dut.u_cond.u_pulse_count.copy2_reg[upset_bit] = ~dut.u_cond.u_pulse_count.copy2_reg[upset_bit];
      endcase
      default:
      case (upset_copy)
        0: dut.u_stamp.copy0_reg[upset_bit] = ~dut.u_stamp.copy0_reg[upset_bit];
        1: dut.u_stamp.copy1_reg[upset_bit] = ~dut.u_stamp.copy1_reg[upset_bit];
        default: dut.u_stamp.copy2_reg[upset_bit] = ~dut.u_stamp.copy2_reg[upset_bit];
      endcase
    endcase
  endtask

  // Replace the delayed state of a tower in one output cycle
  task automatic expect_override(int out_cycle, int w, override_kind_t kind, int a, int b);
    override_kind[out_cycle%HIST][w] = kind;
    override_a[out_cycle%HIST][w] = a;
    override_b[out_cycle%HIST][w] = b;
  endtask

  // Flip one flop in the cycle being applied, and tell the model what the
  // specified output becomes. Stage k of a tower delay holds the state of cycle
  // n - 1 - k, and its age register the cycles since the last clear before n.
  task automatic inject_upset();
    int n;
    int w;
    int d;
    int age;
    bit valid_now;
    bit valid_flipped;
    bit seen;
    upset_due = 1'b0;
    n = cycle;
    upset_kind = rnd() % UPSET_KINDS;
    upset_tower = rnd() % NW;
    upset_copy = rnd() % 3;
    w = upset_tower;
    d = int'(cfg_tower_delay[DW*w+:DW]);
    age = (n - last_clear > 63) ? 63 : n - last_clear;
    seen = 1'b0;
    case (upset_kind)
      UPSET_STAGE: begin
        upset_index = rnd() % STAGES;
        upset_bit   = rnd() % TOWER_W;
        source_flip[(n-1-upset_index)%HIST][w] ^= TOWER_W'(1) << upset_bit;
        seen = d >= 1 && upset_index <= d - 1 && n - 1 - upset_index > last_clear;
      end
      UPSET_LINE_AGE: begin
        upset_bit = rnd() % DW;
        valid_now = age > d;
        valid_flipped = (age ^ (1 << upset_bit)) > d;
        if (d != 0 && valid_now && !valid_flipped) begin
          expect_override(n, w, OVR_ZERO, 0, 0);
          seen = 1'b1;
        end else if (d != 0 && !valid_now && valid_flipped) begin
          expect_override(n, w, OVR_RAW, n - d, 0);
          seen = 1'b1;
        end
      end
      UPSET_AGE: begin
        upset_bit = rnd() % DW;
        flip_copy();
        mismatch_due = 1'b1;
      end
      UPSET_T0: begin
        upset_bit = rnd() % `TK_TIMEBASE_W;
        flip_copy();
        mismatch_due = 1'b1;
        seen = win_open;
      end
      UPSET_SUMMARY: begin
        upset_bit = rnd() % SUM_W;
        flip_copy();
        mismatch_due = 1'b1;
        seen = win_open;
      end
      UPSET_PERIOD: begin
        upset_bit = rnd() % PERIOD_DECODE_W;
        flip_copy();
        mismatch_due = 1'b1;
        seen = cfg_cal_period != 0;
      end
      UPSET_PULSE_FLAGS: begin
        upset_bit = rnd() % 2;
        flip_copy();
        mismatch_due = 1'b1;
        seen = cfg_cal_period != 0;
      end
      UPSET_PULSE_COUNT: begin
        upset_bit = rnd() % `TK_CAL_PERIOD_W;
        flip_copy();
        mismatch_due = 1'b1;
        seen = cfg_cal_period != 0;
      end
      default: begin
        upset_bit = rnd() % BEAT_W;
        flip_copy();
        mismatch_due = 1'b1;
      end
    endcase
    if (upset_kind < UPSET_AGE) ->upset_event;
    upsets_done[upset_kind]++;
    if (seen) upsets_seen[upset_kind]++;
  endtask

  // Expect the mismatch output in the cycle of a copy upset only, before the vote repairs it
  task automatic check_mismatch();
    checks++;
    if (tmr_mismatch !== mismatch_due)
      mismatch($sformatf("tmr_mismatch %b, expected %b", tmr_mismatch, mismatch_due));
    mismatch_due = 1'b0;
  endtask

  // Random traffic with one upset at a time. The bound checkers compare the
  // delays with their own history, so they are off until an upset has passed
  // the deepest tap, and the model alone judges those cycles.
  task automatic run_upset();
    int seed_base;
    seed_base = int'(rng_state[31:0]);
    for (int k = 0; k < UPSET_KINDS; k++) begin
      upsets_done[k] = 0;
      upsets_seen[k] = 0;
    end
    for (int segment = 0; segment < 3; segment++) begin
      rng_state = 64'h2545_F491_4F6C_DD1D ^ 64'(seed_base + segment * 104729);
      $display("%s: segment %0d", test_name, segment);
      for (int w = 0; w < NW; w++) tower_phase[w] = rnd() % 8;
      unavail_burst_left = 0;
      inhibit_burst_left = 0;
      particle_rate = 5000;
      random_background = 1;
      commit_begin();
      random_config();
      commit_end();
      for (int block = 0; block < 150; block++) begin
        int action;
        steps(rnd_range(20, 200));
        action = rnd() % 20;
        if (action == 0) begin
          commit_begin();
          random_config();
          commit_end();
        end else if (action == 1) begin
          random_local_reset();
        end
        $assertoff;
        upset_due = 1'b1;
        steps(2 * `TK_DELAY_MAX);
        $asserton;
      end
      random_background = 0;
      quiet_inputs();
      idle(200);
    end

    // Report the upsets and refuse a run that missed a kind
    for (int k = 0; k < UPSET_KINDS; k++) begin
      $display("%s: %s %0d upsets, %0d with a predicted change, in an open window or with periodic pulses",
               test_name, upset_names[k],
               upsets_done[k], upsets_seen[k]);
      expect_true(upsets_done[k] > 0, $sformatf("no %s upset", upset_names[k]));
      if (k < UPSET_AGE) expect_true(upsets_seen[k] > 0, $sformatf("no %s upset with a change", upset_names[k]));
      if (k == UPSET_T0 || k == UPSET_SUMMARY)
        expect_true(upsets_seen[k] > 0, $sformatf("no %s upset in an open window", upset_names[k]));
      if (k >= UPSET_PERIOD)
        expect_true(upsets_seen[k] > 0, $sformatf("no %s upset with periodic pulses", upset_names[k]));
    end
  endtask
