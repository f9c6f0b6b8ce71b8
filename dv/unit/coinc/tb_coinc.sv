// Coincidence unit testbench

`include "tk_defs.vh"

module tb_coinc;

  localparam NT = `TK_N_TILES;
  localparam NW = `TK_N_TOWERS;
  localparam NL = `TK_LAYERS;
  localparam N_SPK = NT + (NL + 2) * NW;
  localparam DW = `TK_DELAY_W;
  localparam HIST = 128;
  localparam SUM_W = `TK_FE_SUM_W;
  localparam MAX_CYCLES = 3000000;
  localparam TOWER_W = 2 * NL + 3;

  // Clock and the DUT inputs of the current cycle
  reg clk = 1'b0;
  always #5 clk = ~clk;

  reg                          rst_n;
  reg                          local_rst;
  reg                          settle;
  reg  [               NT-1:0] tile_hit;
  reg  [               NT-1:0] tile_unavail;
  reg  [               NW-1:0] frame_stb;
  reg  [               NW-1:0] tower_known;
  reg  [             NW*8-1:0] tkr_x;
  reg  [             NW*8-1:0] tkr_y;
  reg  [             NW*8-1:0] cal_lo;
  reg  [             NW*8-1:0] cal_hi;
  reg  [NW*`TK_FE_FLAGS_W-1:0] fe_flags;
  reg  [   `TK_TIMEBASE_W-1:0] timebase;
  reg                          flywheel;
  reg                          commit_inhibit;
  reg                          unit_inhibit;
  reg                          flush;
  reg  [            NT*DW-1:0] cfg_tile_delay;
  reg  [            NW*DW-1:0] cfg_tower_delay;
  reg  [            NT*NW-1:0] cfg_veto_map;
  reg  [        `TK_WIN_W-1:0] cfg_window;
  reg  [        `TK_WIN_W-1:0] cfg_acd_stretch;
  reg  [        `TK_WIN_W-1:0] cfg_tkr_stretch;
  reg  [        `TK_WIN_W-1:0] cfg_cal_stretch;
  reg  [                  7:0] cfg_cal_low;
  reg  [                  7:0] cfg_cal_high;
  reg  [       `TK_OPEN_W-1:0] cfg_opener_en;
  reg  [ `TK_CAL_PERIOD_W-1:0] cfg_cal_period;
  reg  [               NW-1:0] cfg_pattern_mask;

  wire                         evt_valid;
  wire [   `TK_TIMEBASE_W-1:0] evt_t0;
  wire [            SUM_W-1:0] evt_summary;
  wire                         window_busy;
  wire [            N_SPK-1:0] spike_in;
  wire                         heartbeat;
  // Corrected upsets are counted at the top level
  /* verilator lint_off UNUSEDSIGNAL */
  wire tmr_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  tk_coinc #(
      .N_TILES (NT),
      .N_TOWERS(NW)
  ) dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .local_rst_i       (local_rst),
      .settle_i          (settle),
      .tile_hit_i        (tile_hit),
      .tile_unavail_i    (tile_unavail),
      .frame_stb_i       (frame_stb),
      .tower_known_i     (tower_known),
      .tkr_x_i           (tkr_x),
      .tkr_y_i           (tkr_y),
      .cal_lo_i          (cal_lo),
      .cal_hi_i          (cal_hi),
      .fe_flags_i        (fe_flags),
      .timebase_i        (timebase),
      .flywheel_i        (flywheel),
      .commit_inhibit_i  (commit_inhibit),
      .unit_inhibit_i    (unit_inhibit),
      .flush_i           (flush),
      .restart_i         (flush),
      .cfg_tile_delay_i  (cfg_tile_delay),
      .cfg_tower_delay_i (cfg_tower_delay),
      .cfg_veto_map_i    (cfg_veto_map),
      .cfg_window_i      (cfg_window),
      .cfg_acd_stretch_i (cfg_acd_stretch),
      .cfg_tkr_stretch_i (cfg_tkr_stretch),
      .cfg_cal_stretch_i (cfg_cal_stretch),
      .cfg_cal_low_i     (cfg_cal_low),
      .cfg_cal_high_i    (cfg_cal_high),
      .cfg_opener_en_i   (cfg_opener_en),
      .cfg_cal_period_i  (cfg_cal_period),
      .cfg_pattern_mask_i(cfg_pattern_mask),
      .evt_valid_o       (evt_valid),
      .evt_t0_o          (evt_t0),
      .evt_summary_o     (evt_summary),
      .window_busy_o     (window_busy),
      .spike_in_o        (spike_in),
      .heartbeat_o       (heartbeat),
      .tmr_mismatch_o    (tmr_mismatch)
  );

  // Stimulus for the next cycle, copied to the DUT inputs after each edge
  bit                     s_local_rst;
  bit                     s_settle;
  bit    [        NT-1:0] s_tile_hit;
  bit    [        NT-1:0] s_tile_unavail;
  bit    [        NW-1:0] s_known;
  bit    [           7:0] s_x                  [NW];
  bit    [           7:0] s_y                  [NW];
  bit    [           7:0] s_lo                 [NW];
  bit    [           7:0] s_hi                 [NW];
  bit                     s_flywheel;
  bit                     s_commit_inhibit;
  bit                     s_unit_inhibit_extra;
  bit                     s_flush;
  int                     s_tile_delay         [NT];
  int                     s_tower_delay        [NW];
  bit    [     NT*NW-1:0] s_veto_map;
  int                     s_window;
  int                     s_acd;
  int                     s_tkr;
  int                     s_cal;
  int                     s_cal_low;
  int                     s_cal_high;
  bit    [`TK_OPEN_W-1:0] s_opener_en;
  int                     s_period;
  bit    [        NW-1:0] s_pattern_mask;

  // Bookkeeping
  int                     cycle;
  int                     timebase_offset;
  int                     errors;
  int                     checks;
  int                     spike_skip_until;
  string                  test_name;
  bit                     random_background;
  bit                     running;
  bit                     upset_due;

  typedef struct {
    int cycle;
    int t0;
    bit [SUM_W-1:0] summary;
  } event_t;
  event_t             events     [   $];

  // Reference model state
  bit     [   NT-1:0] h_hist     [HIST];
  bit     [   NT-1:0] u_hist     [HIST];
  bit                 k_hist     [HIST] [NW];
  bit     [      7:0] x_hist     [HIST] [NW];
  bit     [      7:0] y_hist     [HIST] [NW];
  bit     [      7:0] lo_hist    [HIST] [NW];
  bit     [      7:0] hi_hist    [HIST] [NW];

  bit     [   NT-1:0] hd_hist    [HIST];
  bit     [   NT-1:0] ud_hist    [HIST];
  bit     [NW*NL-1:0] xd_hist    [HIST];
  bit     [NW*NL-1:0] yd_hist    [HIST];
  bit     [   NW-1:0] cld_hist   [HIST];
  bit     [   NW-1:0] chd_hist   [HIST];
  bit     [   NW-1:0] unkd_hist  [HIST];

  bit     [   NT-1:0] xs_tile;
  bit     [   NT-1:0] xs_unav;
  bit     [NW*NL-1:0] xs_x;
  bit     [NW*NL-1:0] xs_y;
  bit     [   NW-1:0] xs_cl;
  bit     [   NW-1:0] xs_ch;
  bit     [   NW-1:0] xs_unk;

  bit     [   NW-1:0] c_track;
  bit     [   NW-1:0] c_veto;
  bit     [   NW-1:0] c_uveto;
  bit     [   NW-1:0] c_cl;
  bit     [   NW-1:0] c_ch;
  bit     [   NW-1:0] c_unk;
  bit     [   NT-1:0] c_tile;
  bit     [   NW-1:0] p_track;
  bit     [   NW-1:0] p_cl;
  bit     [   NW-1:0] p_ch;
  bit     [   NT-1:0] p_tile;
  bit                 p_periodic;
  bit                 p_pattern;

  // Upset effects on the delayed tower state: a flip by source cycle (a stage),
  // and a flip or a replacement by output cycle (the output and tap registers)
  typedef enum {
    OVR_NONE,
    OVR_ZERO,
    OVR_RAW,
    OVR_RAW_OR
  } override_kind_t;

  bit             [TOWER_W-1:0] source_flip  [HIST][NW];
  bit             [TOWER_W-1:0] output_flip  [HIST][NW];
  override_kind_t               override_kind[HIST][NW];
  int                           override_a   [HIST][NW];
  int                           override_b   [HIST][NW];

  int                           last_clear;
  int                           last_flush;
  bit                           win_open;
  int                           win_t0_cycle;
  int                           win_t0_stamp;
  int                           win_len;
  bit             [  SUM_W-1:0] win_summary;

  // Seeded generator
  bit             [       63:0] rng_state;

  function automatic int unsigned rnd();
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    return rng_state[31:0];
  endfunction

  function automatic int rnd_range(int lo, int hi);
    return lo + int'(rnd() % (hi - lo + 1));
  endfunction

  function automatic bit chance(int per_million);
    return (rnd() % 1000000) < per_million;
  endfunction

  // Report a mismatch
  task automatic mismatch(string what);
    errors++;
    if (errors <= 20) $display("ERROR cycle %0d: %s", cycle, what);
  endtask

  task automatic expect_true(bit cond, string what);
    checks++;
    if (!cond) mismatch(what);
  endtask

  // Reset the reference to the state after the global reset
  task automatic ref_reset();
    for (int m = 0; m < HIST; m++) begin
      h_hist[m] = '0;
      u_hist[m] = '0;
      hd_hist[m] = '0;
      ud_hist[m] = '0;
      xd_hist[m] = '0;
      yd_hist[m] = '0;
      cld_hist[m] = '0;
      chd_hist[m] = '0;
      unkd_hist[m] = '0;
      for (int w = 0; w < NW; w++) begin
        source_flip[m][w] = '0;
        output_flip[m][w] = '0;
        override_kind[m][w] = OVR_NONE;
        k_hist[m][w] = 1'b0;
        x_hist[m][w] = 8'h00;
        y_hist[m][w] = 8'h00;
        lo_hist[m][w] = 8'h00;
        hi_hist[m][w] = 8'h00;
      end
    end
    xs_tile = '0;
    xs_unav = '0;
    xs_x = '0;
    xs_y = '0;
    xs_cl = '0;
    xs_ch = '0;
    xs_unk = '0;
    c_track = '0;
    c_veto = '0;
    c_uveto = '0;
    c_cl = '0;
    c_ch = '0;
    c_unk = '0;
    c_tile = '0;
    p_track = '0;
    p_cl = '0;
    p_ch = '0;
    p_tile = '0;
    p_periodic = 1'b0;
    p_pattern = 1'b0;
    last_clear = -1;
    last_flush = 0;
    win_open = 1'b0;
    win_summary = '0;
  endtask

  // Tower state of cycle m as the delay stores it, calorimeter flags included
  function automatic bit [TOWER_W-1:0] tower_raw(int m, int w);
    bit known;
    known = k_hist[m%HIST][w];
    return {
      known && (hi_hist[m%HIST][w] >= cfg_cal_high),
      known && (lo_hist[m%HIST][w] >= cfg_cal_low),
      y_hist[m%HIST][w],
      x_hist[m%HIST][w],
      known
    };
  endfunction

  // Evaluate the specification for the current cycle and compare
  task automatic ref_cycle();
    int n;
    int slot;
    bit [NT-1:0] hd;
    bit [NT-1:0] ud;
    bit [NW*NL-1:0] xd;
    bit [NW*NL-1:0] yd;
    bit [NW-1:0] cld;
    bit [NW-1:0] chd;
    bit [NW-1:0] unkd;
    bit [N_SPK-1:0] spk;
    bit periodic;
    bit pattern;
    bit [NW-1:0] track_rise;
    bit [NT-1:0] tile_rise;
    bit [NW-1:0] cl_rise;
    bit [NW-1:0] ch_rise;
    bit periodic_rise;
    bit pattern_rise;
    bit any_open;
    bit in_window;
    bit rearm;
    bit busy;
    bit in_reset;
    bit [NW-1:0] uveto_eff;
    bit [SUM_W-1:0] bits;
    bit opened;
    int clear_now;
    int s_unk_len;
    bit [NT-1:0] ns_tile;
    bit [NT-1:0] ns_unav;
    bit [NW*NL-1:0] ns_x;
    bit [NW*NL-1:0] ns_y;
    bit [NW-1:0] ns_cl;
    bit [NW-1:0] ns_ch;
    bit [NW-1:0] ns_unk;
    bit [NL-1:0] coinc;

    n = cycle;
    slot = n % HIST;

    // Record the inputs of this cycle
    h_hist[slot] = tile_hit;
    u_hist[slot] = tile_unavail;
    for (int w = 0; w < NW; w++) begin
      source_flip[slot][w] = '0;
      k_hist[slot][w] = tower_known[w];
      x_hist[slot][w] = tkr_x[8*w+:8];
      y_hist[slot][w] = tkr_y[8*w+:8];
      lo_hist[slot][w] = cal_lo[8*w+:8];
      hi_hist[slot][w] = cal_hi[8*w+:8];
    end

    // Delay, with everything at or before the last clear read as cleared
    for (int t = 0; t < NT; t++) begin
      int src;
      src   = n - int'(cfg_tile_delay[DW*t+:DW]);
      hd[t] = (src > last_clear) ? h_hist[src%HIST][t] : 1'b0;
      ud[t] = (src > last_clear) ? u_hist[src%HIST][t] : 1'b0;
    end
    for (int w = 0; w < NW; w++) begin
      int src;
      bit [TOWER_W-1:0] state;
      src   = n - int'(cfg_tower_delay[DW*w+:DW]);
      state = (src > last_clear) ? tower_raw(src, w) ^ source_flip[src%HIST][w] : '0;
      case (override_kind[slot][w])
        OVR_ZERO: state = '0;
        OVR_RAW: state = tower_raw(override_a[slot][w], w);
        OVR_RAW_OR: state = tower_raw(override_a[slot][w], w) | tower_raw(override_b[slot][w], w);
        default: ;
      endcase
      state = state ^ output_flip[slot][w];
      override_kind[slot][w] = OVR_NONE;
      output_flip[slot][w] = '0;
      unkd[w] = !state[0];
      xd[NL*w+:NL] = state[1+:NL];
      yd[NL*w+:NL] = state[1+NL+:NL];
      cld[w] = state[1+2*NL];
      chd[w] = state[2+2*NL];
    end
    hd_hist[slot] = hd;
    ud_hist[slot] = ud;
    xd_hist[slot] = xd;
    yd_hist[slot] = yd;
    cld_hist[slot] = cld;
    chd_hist[slot] = chd;
    unkd_hist[slot] = unkd;

    // Spike inputs
    spk = '0;
    spk[NT-1:0] = hd;
    spk[NT+:NW*NL] = xd & yd;
    for (int w = 0; w < NW; w++) begin
      spk[NT+NL*NW+2*w]   = cld[w];
      spk[NT+NL*NW+2*w+1] = chd[w];
    end
    if (n > spike_skip_until) begin
      checks++;
      if (spike_in !== spk) mismatch($sformatf("spike_in %h, expected %h", spike_in, spk));
    end

    // Periodic pulse and pattern match
    periodic = (cfg_cal_period != 0) && (n > last_flush) && ((n - last_flush) % int'(cfg_cal_period) == 0);
    pattern = (cfg_pattern_mask != 0) && ((c_track & cfg_pattern_mask) == cfg_pattern_mask);

    // Rises against the edge detector history
    track_rise = c_track & ~p_track;
    tile_rise = c_tile & ~p_tile;
    cl_rise = c_cl & ~p_cl;
    ch_rise = c_ch & ~p_ch;
    periodic_rise = periodic & !p_periodic;
    pattern_rise = pattern & !p_pattern;
    any_open = (cfg_opener_en[`TK_OPEN_TRACK] && track_rise != 0) ||
        (cfg_opener_en[`TK_OPEN_CAL_LOW] && cl_rise != 0) ||
        (cfg_opener_en[`TK_OPEN_CAL_HIGH] && ch_rise != 0) ||
        (cfg_opener_en[`TK_OPEN_TILE] && tile_rise != 0) ||
        (cfg_opener_en[`TK_OPEN_PERIODIC] && periodic_rise) ||
        (cfg_opener_en[`TK_OPEN_PATTERN] && pattern_rise);

    // Window state of this cycle
    in_window = win_open && (n <= win_t0_cycle + win_len - 1);
    rearm = win_open && (n == win_t0_cycle + win_len);
    opened = 1'b0;
    if (!in_window && !rearm && any_open && !commit_inhibit && !unit_inhibit) begin
      opened = 1'b1;
      win_open = 1'b1;
      win_t0_cycle = n;
      win_t0_stamp = int'(timebase);
      win_len = int'(cfg_window);
      win_summary = '0;
      in_window = 1'b1;
    end
    busy = in_window || rearm;

    // Condition summary of this cycle
    in_reset = local_rst || settle;
    uveto_eff = c_uveto | {NW{in_reset}};
    bits = '0;
    bits[`TK_SUM_TRACK] = (c_track != 0);
    bits[`TK_SUM_TRACK_VETOED] = ((track_rise & c_veto) != 0);
    bits[`TK_SUM_TRACK_CLEAR] = ((track_rise & ~c_veto & ~uveto_eff) != 0);
    bits[`TK_SUM_CAL_LOW] = (c_cl != 0);
    bits[`TK_SUM_CAL_HIGH] = (c_ch != 0);
    bits[`TK_SUM_TILE] = (c_tile != 0);
    bits[`TK_SUM_PERIODIC] = periodic;
    bits[`TK_SUM_PATTERN] = pattern;
    bits[`TK_SUM_UNKNOWN_TOWER] = (c_unk != 0) || in_reset;
    bits[`TK_SUM_UNKNOWN_VETO] = ((track_rise & uveto_eff) != 0) || in_reset;
    bits[`TK_SUM_FLYWHEEL] = flywheel;

    // Compare the window outputs
    checks++;
    if (window_busy !== busy) mismatch($sformatf("window_busy %b, expected %b", window_busy, busy));
    checks++;
    if (evt_valid !== rearm) mismatch($sformatf("evt_valid %b, expected %b", evt_valid, rearm));
    if (rearm) begin
      checks++;
      if (evt_t0 !== win_t0_stamp[15:0])
        mismatch($sformatf("evt_t0 %0d, expected %0d", evt_t0, win_t0_stamp));
      checks++;
      if (evt_summary !== win_summary)
        mismatch($sformatf("evt_summary %h, expected %h", evt_summary, win_summary));
      win_open = 1'b0;
    end
    if (evt_valid) begin
      event_t e;
      e.cycle = n;
      e.t0 = int'(evt_t0);
      e.summary = evt_summary;
      events.push_back(e);
    end
    if (in_window) win_summary = win_summary | bits;

    // Stretch into the next cycle, never reaching back over a clear
    clear_now = (flush || local_rst) ? n : last_clear;
    s_unk_len = (cfg_tkr_stretch > cfg_cal_stretch) ? int'(cfg_tkr_stretch) : int'(cfg_cal_stretch);
    ns_tile = '0;
    ns_unav = '0;
    ns_x = '0;
    ns_y = '0;
    ns_cl = '0;
    ns_ch = '0;
    ns_unk = '0;
    for (int j = 0; j < 32; j++) begin
      int m;
      m = n - j;
      if (m > clear_now) begin
        if (j < int'(cfg_acd_stretch)) begin
          ns_tile |= hd_hist[m%HIST];
          ns_unav |= ud_hist[m%HIST];
        end
        if (j < int'(cfg_tkr_stretch)) begin
          ns_x |= xd_hist[m%HIST];
          ns_y |= yd_hist[m%HIST];
        end
        if (j < int'(cfg_cal_stretch)) begin
          ns_cl |= cld_hist[m%HIST];
          ns_ch |= chd_hist[m%HIST];
        end
        if (j < s_unk_len) ns_unk |= unkd_hist[m%HIST];
      end
    end

    // Edge detector history, cleared by the flush
    p_track = flush ? '0 : c_track;
    p_cl = flush ? '0 : c_cl;
    p_ch = flush ? '0 : c_ch;
    p_tile = flush ? '0 : c_tile;
    p_periodic = flush ? 1'b0 : periodic;
    p_pattern = flush ? 1'b0 : pattern;

    // Condition stage from the stretched signals of this cycle
    for (int w = 0; w < NW; w++) begin
      coinc = xs_x[NL*w+:NL] & xs_y[NL*w+:NL];
      c_track[w] = 1'b0;
      for (int i = 0; i + 2 < NL; i++) c_track[w] |= coinc[i] & coinc[i+1] & coinc[i+2];
      c_veto[w]  = 1'b0;
      c_uveto[w] = 1'b0;
      for (int t = 0; t < NT; t++) begin
        if (cfg_veto_map[t*NW+w]) begin
          c_veto[w] |= xs_tile[t];
          c_uveto[w] |= xs_unav[t];
        end
      end
    end
    c_cl = xs_cl;
    c_ch = xs_ch;
    c_unk = xs_unk;
    c_tile = xs_tile;

    xs_tile = ns_tile;
    xs_unav = ns_unav;
    xs_x = ns_x;
    xs_y = ns_y;
    xs_cl = ns_cl;
    xs_ch = ns_ch;
    xs_unk = ns_unk;

    last_clear = clear_now;
    if (flush) last_flush = n;
  endtask

  // Advance one cycle; the clocked process below drives the stimulus and checks
  task automatic step();
    @(posedge clk);
    #3;
  endtask

  always @(posedge clk) begin
    if (running) begin
      #1;
      cycle++;
      apply_and_check();
    end
  end

  task automatic apply_and_check();
    if (random_background) background();
    if (cycle > MAX_CYCLES) begin
      $display("FAIL %s: watchdog expired at cycle %0d", test_name, cycle);
      $finish(0);
    end
    local_rst = s_local_rst;
    settle = s_settle;
    tile_hit = s_tile_hit;
    tile_unavail = s_tile_unavail;
    tower_known = s_known;
    for (int w = 0; w < NW; w++) begin
      tkr_x[8*w+:8]  = s_x[w];
      tkr_y[8*w+:8]  = s_y[w];
      cal_lo[8*w+:8] = s_lo[w];
      cal_hi[8*w+:8] = s_hi[w];
    end
    timebase = 16'((cycle + timebase_offset) % 65536);
    flywheel = s_flywheel;
    commit_inhibit = s_commit_inhibit;
    unit_inhibit = s_unit_inhibit_extra | s_settle | s_local_rst;
    flush = s_flush;
    for (int t = 0; t < NT; t++) cfg_tile_delay[DW*t+:DW] = s_tile_delay[t][DW-1:0];
    for (int w = 0; w < NW; w++) cfg_tower_delay[DW*w+:DW] = s_tower_delay[w][DW-1:0];
    cfg_veto_map = s_veto_map;
    cfg_window = s_window[`TK_WIN_W-1:0];
    cfg_acd_stretch = s_acd[`TK_WIN_W-1:0];
    cfg_tkr_stretch = s_tkr[`TK_WIN_W-1:0];
    cfg_cal_stretch = s_cal[`TK_WIN_W-1:0];
    cfg_cal_low = s_cal_low[7:0];
    cfg_cal_high = s_cal_high[7:0];
    cfg_opener_en = s_opener_en;
    cfg_cal_period = s_period[`TK_CAL_PERIOD_W-1:0];
    cfg_pattern_mask = s_pattern_mask;
    frame_stb = '0;
    fe_flags = '0;
    if (upset_due) inject_upset();
    #1;
    ref_cycle();
    if (test_name == "coinc_upset") check_mismatch();
    if (test_name == "coinc_delay_change") delay_check();
    if (cycle % 50000 == 0)
      $display(
          "%s: cycle %0d, %0d events, %0d checks, %0d errors",
          test_name,
          cycle,
          events.size(),
          checks,
          errors
      );
  endtask

  task automatic steps(int count);
    repeat (count) step();
  endtask

  // Quiet inputs and the shipped configuration
  task automatic quiet_inputs();
    s_local_rst = 0;
    s_settle = 0;
    s_tile_hit = '0;
    s_tile_unavail = '0;
    s_known = '1;
    for (int w = 0; w < NW; w++) begin
      s_x[w]  = 0;
      s_y[w]  = 0;
      s_lo[w] = 0;
      s_hi[w] = 0;
    end
    s_flywheel = 0;
    s_commit_inhibit = 0;
    s_unit_inhibit_extra = 0;
    s_flush = 0;
  endtask

  task automatic default_config();
    for (int t = 0; t < NT; t++) s_tile_delay[t] = 0;
    for (int w = 0; w < NW; w++) s_tower_delay[w] = 0;
    s_veto_map = '0;
    for (int t = 0; t < NT; t++) s_veto_map[t*NW+(t%NW)] = 1'b1;
    s_window = 8;
    s_acd = 4;
    s_tkr = 8;
    s_cal = 8;
    s_cal_low = 16;
    s_cal_high = 128;
    s_opener_en = 6'h07;
    s_period = 0;
    s_pattern_mask = '0;
  endtask

  // Run a commit the way the configuration unit does: inhibit, drain, copy, flush, settle
  task automatic commit_begin();
    s_commit_inhibit = 1;
    steps(3);
    while (window_busy) step();
  endtask

  task automatic commit_end();
    spike_skip_until = cycle + 2;
    step();
    s_flush = 1;
    step();
    s_flush = 0;
    steps(128);
    s_commit_inhibit = 0;
  endtask

  // Drive one tower frame state from the next cycle on
  task automatic set_tower(int w, bit known, bit [7:0] x, bit [7:0] y, bit [7:0] lo, bit [7:0] hi);
    s_known[w] = known;
    s_x[w] = known ? x : 8'h00;
    s_y[w] = known ? y : 8'h00;
    s_lo[w] = known ? lo : 8'h00;
    s_hi[w] = known ? hi : 8'h00;
  endtask

  task automatic clear_towers();
    for (int w = 0; w < NW; w++) set_tower(w, 1, 0, 0, 0, 0);
  endtask

  // Pulse tile hits for one cycle
  task automatic hit_tile(int t);
    s_tile_hit[t] = 1'b1;
    step();
    s_tile_hit[t] = 1'b0;
  endtask

  // Count events whose valid cycle falls after a given cycle
  function automatic int events_since(int from_cycle);
    int count;
    count = 0;
    foreach (events[i]) if (events[i].cycle > from_cycle) count++;
    return count;
  endfunction

  function automatic int first_event_since(int from_cycle);
    foreach (events[i]) if (events[i].cycle > from_cycle) return i;
    return -1;
  endfunction

  function automatic int stamp_of(int n);
    return (n + timebase_offset) % 65536;
  endfunction

  // Settle until every line and window is idle
  int beats;
  always @(posedge clk) if (heartbeat) beats++;

  task automatic idle(int count);
    steps(count);
    while (window_busy) step();
    step();
  endtask

  `include "tb_coinc_directed.svh"
  `include "tb_coinc_random.svh"
  `include "tb_coinc_upset.svh"
  `include "tb_coinc_delay.svh"

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "coinc_directed";
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    errors = 0;
    checks = 0;
    timebase_offset = 65536 - 300;
    spike_skip_until = -1;
    quiet_inputs();
    default_config();

    // Hold the global reset, then start cycle 0
    rst_n = 0;
    local_rst = 0;
    settle = 0;
    flush = 0;
    commit_inhibit = 0;
    unit_inhibit = 0;
    repeat (4) @(posedge clk);
    #1;
    rst_n = 1;
    cycle = 0;
    ref_reset();
    delay_ref_reset();
    running = 1;
    apply_and_check();
    #1;

    $display("%s: seed %0d", test_name, seed);
    if (test_name == "coinc_directed") run_directed();
    else if (test_name == "coinc_random") run_random();
    else if (test_name == "coinc_upset") run_upset();
    else if (test_name == "coinc_delay_change") run_delay_change();
    else begin
      $display("FAIL %s: unknown test", test_name);
      $finish(0);
    end

    if (checks == 0) begin
      $display("FAIL %s: no checks ran", test_name);
    end else if (errors != 0) begin
      $display("FAIL %s: %0d mismatches in %0d checks", test_name, errors, checks);
    end else begin
      $display("%s: %0d cycles, %0d events, %0d checks", test_name, cycle, events.size(), checks);
      $display("PASS %s", test_name);
    end
    $finish(0);
  end

endmodule
