// Proof harnesses in simulation

`include "tk_defs.vh"

module props_tb;

  localparam N_ENG = `TK_N_ENG;
  localparam N_OUT = `TK_N_OUT;
  localparam N_WATCH = 4;
  localparam TW = `TK_WD_TIMEOUT_W;

  integer cycles;
  integer cycle = 0;

  reg clk = 1'b0;

  always #5 clk = !clk;

  // Trigger with a random latency and window, and with the most events in flight
  reg [1:0] evt_fire;
  reg [2*`TK_FE_SUM_W-1:0] evt_summary;
  reg [1:0] local_rst;
  wire [1:0] local_rst_in;
  reg [1:0] settle;
  reg [1:0] out_settle;
  reg [1:0] busy;
  reg [1:0] commit_inhibit;
  reg [1:0] unit_inhibit;
  reg [1:0] msg_room;
  reg [1:0] nn_valid;
  reg [2*N_OUT-1:0] nn_spikes;
  reg [2*`TK_NNF_W-1:0] nn_flags;
  reg [2*N_ENG-1:0] presc_pass;
  reg [2*`TK_LAT_W-1:0] latency;
  reg [2*`TK_WIN_W-1:0] window;
  reg [2*N_ENG-1:0] eng_enable;
  reg [2*N_ENG*`TK_COND_W-1:0] eng_require;
  reg [2*N_ENG*`TK_COND_W-1:0] eng_forbid;
  reg [2*`TK_FLAG_W-1:0] policy;
  reg [2*`TK_DEADTIME_W-1:0] deadtime;
  reg [2*`TK_T0_W-1:0] probe;

  genvar k;
  generate
    for (k = 0; k < 2; k = k + 1) begin : g_trigger
      trigger_harness #(
          .N_ENG(N_ENG),
          .N_OUT(N_OUT),
          .PART (3)
      ) u_harness (
          .clk           (clk),
          .evt_fire      (evt_fire[k]),
          .evt_summary   (evt_summary[k*`TK_FE_SUM_W+:`TK_FE_SUM_W]),
          .local_rst     (local_rst_in[k]),
          .settle        (settle[k]),
          .out_settle    (out_settle[k]),
          .busy          (busy[k]),
          .commit_inhibit(commit_inhibit[k]),
          .unit_inhibit  (unit_inhibit[k]),
          .msg_room      (msg_room[k]),
          .nn_valid      (nn_valid[k]),
          .nn_spikes     (nn_spikes[k*N_OUT+:N_OUT]),
          .nn_flags      (nn_flags[k*`TK_NNF_W+:`TK_NNF_W]),
          .presc_pass    (presc_pass[k*N_ENG+:N_ENG]),
          .latency       (latency[k*`TK_LAT_W+:`TK_LAT_W]),
          .window        (window[k*`TK_WIN_W+:`TK_WIN_W]),
          .eng_enable    (eng_enable[k*N_ENG+:N_ENG]),
          .eng_require   (eng_require[k*N_ENG*`TK_COND_W+:N_ENG*`TK_COND_W]),
          .eng_forbid    (eng_forbid[k*N_ENG*`TK_COND_W+:N_ENG*`TK_COND_W]),
          .policy        (policy[k*`TK_FLAG_W+:`TK_FLAG_W]),
          .deadtime      (deadtime[k*`TK_DEADTIME_W+:`TK_DEADTIME_W]),
          .probe         (probe[k*`TK_T0_W+:`TK_T0_W])
      );
    end
  endgenerate

  // Watchdogs with timeouts of 1, 2 and two random values
  reg [N_WATCH-1:0] heartbeat;
  reg [N_WATCH*TW-1:0] timeout;

  generate
    for (k = 0; k < N_WATCH; k = k + 1) begin : g_watch
      watchdog_progress_harness u_harness (
          .clk      (clk),
          .heartbeat(heartbeat[k]),
          .timeout  (timeout[k*TW+:TW])
      );
    end
  endgenerate

  // Triplicated register under single upsets
  reg tmr_rst_n;
  reg tmr_load;
  reg [3:0] tmr_data;
  reg [1:0] upset_copy;
  reg [3:0] upset_bits;

  tmr_upset_harness u_tmr (
      .clk       (clk),
      .rst_n     (tmr_rst_n),
      .load      (tmr_load),
      .data      (tmr_data),
      .upset_copy(upset_copy),
      .upset_bits(upset_bits)
  );

  // Counters with free decisions, dead cycles and resets
  reg count_rst_n;
  reg pps;
  reg [31:0] mission_time;
  reg mission_time_valid;
  reg [`TK_TAG_CYC_W-1:0] time_nominal;
  reg [23:0] time_tolerance;
  reg [N_ENG*`TK_PRESCALE_W-1:0] prescale;
  reg cycle_dead;
  reg decide_stb;
  reg [`TK_CLASS_W-1:0] decide_class;
  reg [N_ENG-1:0] eng_fired;
  reg [N_ENG-1:0] eng_passed;
  reg [N_ENG-1:0] presc_step;
  reg [8:0] spike_drop;
  reg snapshot;

  live_dead_harness #(
      .N_ENG(N_ENG)
  ) u_counters (
      .clk               (clk),
      .rst_n             (count_rst_n),
      .pps               (pps),
      .mission_time      (mission_time),
      .mission_time_valid(mission_time_valid),
      .time_nominal      (time_nominal),
      .time_tolerance    (time_tolerance),
      .prescale          (prescale),
      .cycle_dead        (cycle_dead),
      .decide_stb        (decide_stb),
      .decide_class      (decide_class),
      .eng_fired         (eng_fired),
      .eng_passed        (eng_passed),
      .presc_step        (presc_step),
      .spike_drop        (spike_drop),
      .snapshot          (snapshot)
  );

  // Configuration with host commits, mask updates and safe loads during traffic
  reg cfg_local_rst;
  reg apb_psel;
  reg apb_penable;
  reg [`TK_APB_ADDR_W-1:0] apb_paddr;
  reg [31:0] apb_pwdata;
  reg [`TK_TIMEBASE_W-1:0] cfg_timebase;
  reg [`TK_N_UNITS-1:0] cfg_unit_rst;
  reg window_busy;
  reg events_in_flight;
  reg mask_request;
  reg safe_request;

  atomic_commit_harness u_cfg (
      .clk                   (clk),
      .local_rst_i           (cfg_local_rst),
      .s_apb_psel            (apb_psel),
      .s_apb_penable         (apb_penable),
      .s_apb_pwrite          (1'b1),
      .s_apb_paddr           (apb_paddr),
      .s_apb_pwdata          (apb_pwdata),
      .s_apb_pstrb           (4'hF),
      .s_apb_pprot           (3'd0),
      .timebase_i            (cfg_timebase),
      .flywheel_i            ('0),
      .unit_rst_i            (cfg_unit_rst),
      .window_busy_i         (window_busy),
      .events_in_flight_i    (events_in_flight),
      .mask_request_i        (mask_request),
      .safe_request_i        (safe_request),
      .snap_elapsed_i        ('0),
      .snap_live_i           ('0),
      .snap_dead_i           ('0),
      .snap_time_i           ('0),
      .event_number_i        ('0),
      .class_counts_i        ('0),
      .eng_fired_counts_i    ('0),
      .eng_passed_counts_i   ('0),
      .presc_counts_i        ('0),
      .spike_overflow_count_i('0),
      .pps_early_count_i     ('0),
      .pps_step_count_i      ('0),
      .tmr_mismatch_count_i  ('0),
      .link_locked_i         ('0),
      .tower_known_i         ('0),
      .fe_flags_i            ('0),
      .link_crc_errors_i     ('0),
      .link_sync_errors_i    ('0),
      .link_seq_errors_i     ('0),
      .link_lock_losses_i    ('0),
      .fault_valid_i         ('0),
      .fault_unit_i          ('0),
      .fault_cause_i         ('0),
      .fault_time_i          ('0),
      .fault_level_i         ('0),
      .fault_overflow_i      ('0),
      .wd_reset_count_i      ('0),
      .upset_count_i         ('0),
      .masklog_valid_i       ('0),
      .masklog_readout_i     ('0),
      .masklog_new_mask_i    ('0),
      .masklog_cause_i       ('0),
      .masklog_time_i        ('0),
      .masklog_level_i       ('0),
      .masklog_overflow_i    ('0),
      .hm_hot_i              ('0),
      .hm_dead_i             ('0),
      .hm_stuck_i            ('0),
      .hm_automask_i         ('0),
      .ro_mask_i             ('0),
      .rate_rd_ack_i         ('0),
      .rate_rd_data_i        ('0),
      .l1_wt_ack_i           ('0),
      .l1_wt_err_i           ('0),
      .l1_wt_rdata_i         ('0),
      .l1_wt_status_i        ('0),
      .l2_wt_ack_i           ('0),
      .l2_wt_err_i           ('0),
      .l2_wt_rdata_i         ('0),
      .l2_wt_status_i        ('0),
      .l1_corrected_i        ('0),
      .l1_uncorrectable_i    ('0),
      .l2_corrected_i        ('0),
      .l2_uncorrectable_i    ('0),
      .l1_invalid_i          ('0),
      .l2_invalid_i          ('0)
  );

  // Return a random bit that is high one time in n
  function automatic one_in(input integer n);
    one_in = ($urandom % n) == 0;
  endfunction

  // Pick the settings held through the run
  integer i;

  initial begin
    latency = {8'd255, 8'(`TK_LAT_MIN + $urandom % (`TK_LAT_MAX - `TK_LAT_MIN + 1))};
    window = {6'd1, 6'(1 + $urandom % `TK_WIN_MAX)};
    probe = {$urandom, $urandom};
    eng_enable = {$urandom, $urandom};
    for (i = 0; i < 2 * N_ENG; i = i + 1) begin
      eng_require[i*`TK_COND_W+:`TK_COND_W] = $urandom & $urandom & $urandom;
      eng_forbid[i*`TK_COND_W+:`TK_COND_W]  = $urandom & $urandom & $urandom;
    end
    policy = $urandom;
    deadtime = {16'(1 + $urandom % 8), 16'(1 + $urandom % 8)};
    timeout = {16'(41 + $urandom % 260), 16'(3 + $urandom % 38), 16'd2, 16'd1};
    time_nominal = 27'(1024 + $urandom % 1024);
    time_tolerance = 24'($urandom % 200);
    prescale = {$urandom, $urandom};
  end

  // Drive the free inputs from the edge, as registers would
  reg tmr_rst_next;
  reg [1:0] flip_copy;
  reg [3:0] flip_bits;

  initial begin
    evt_fire = 2'b00;
    settle = 2'b00;
    local_rst = 2'b00;
    heartbeat = 0;
    tmr_rst_n = 1'b0;
    upset_copy = 2'd0;
    upset_bits = 4'h0;
    count_rst_n = 1'b0;
    cfg_local_rst = 1'b0;
    apb_psel = 1'b0;
    apb_penable = 1'b0;
    cfg_timebase = 0;
    cfg_unit_rst = 0;
    window_busy = 1'b0;
    events_in_flight = 1'b0;
    mask_request = 1'b0;
    safe_request = 1'b0;
  end

  always @(posedge clk) begin
    evt_fire <= {1'b1, one_in(2)};
    evt_summary <= {$urandom, $urandom};
    settle <= {one_in(200), one_in(200)};
    out_settle <= {one_in(100), one_in(100)};
    busy <= {one_in(8), one_in(8)};
    commit_inhibit <= {one_in(50), one_in(50)};
    unit_inhibit <= {one_in(50), one_in(50)};
    msg_room <= {!one_in(10), !one_in(10)};
    nn_valid <= {!one_in(4), !one_in(4)};
    nn_spikes <= $urandom;
    nn_flags <= $urandom;
    presc_pass <= $urandom;

    for (i = 0; i < N_WATCH; i = i + 1) begin
      heartbeat[i] <= one_in(i < 2 ? 3 : (i == 2 ? 30 : 200));
    end

    tmr_rst_next = cycle >= 2 && !one_in(500);
    tmr_rst_n <= tmr_rst_next;
    tmr_load <= one_in(3);
    tmr_data <= $urandom;
    upset_copy <= $urandom % 3;
    upset_bits <= (tmr_rst_next && upset_bits == 4'h0 && one_in(4)) ? 4'($urandom) : 4'h0;

    count_rst_n <= cycle >= 2 && !one_in(3000);
    pps <= one_in(1500);
    mission_time <= $urandom;
    mission_time_valid <= one_in(4);
    cycle_dead <= one_in(3);
    decide_stb <= one_in(4);
    decide_class <= $urandom % 5;
    eng_fired <= $urandom;
    eng_passed <= $urandom;
    presc_step <= $urandom;
    spike_drop <= $urandom % 3;
    snapshot <= one_in(50);
  end

  // Open windows only outside the commit inhibit, and put events in flight from open windows
  always @(posedge clk) begin
    cfg_timebase  <= cfg_timebase + 1'b1;
    cfg_local_rst <= one_in(2000);
    cfg_unit_rst  <= one_in(1000) ? `TK_N_UNITS'(1) << ($urandom % `TK_N_UNITS) : 0;
    mask_request  <= one_in(700);
    safe_request  <= one_in(5000);
    if (window_busy) window_busy <= !one_in(6);
    else window_busy <= !u_cfg.commit_inhibit_o && one_in(8);
    if (events_in_flight) events_in_flight <= !one_in(10);
    else events_in_flight <= window_busy && one_in(2);
  end

  // Write shadow registers and request host commits over APB
  always @(posedge clk) begin
    if (!apb_psel) begin
      if (one_in(4)) begin
        apb_psel <= 1'b1;
        case ($urandom % 6)
          0: {apb_paddr, apb_pwdata} <= {16'h0008, 32'd1};
          1: {apb_paddr, apb_pwdata} <= {16'h1004, 32'(96 + $urandom % 160)};
          2:
          {apb_paddr, apb_pwdata} <= {
            16'h1008,
            2'd0,
            6'(1 + $urandom % 32),
            2'd0,
            6'(1 + $urandom % 32),
            2'd0,
            6'(1 + $urandom % 32),
            2'd0,
            6'(1 + $urandom % 32)
          };
          3: {apb_paddr, apb_pwdata} <= {16'h1010, 25'd0, 7'($urandom)};
          4: {apb_paddr, apb_pwdata} <= {16'h1380, 32'(64 + $urandom % 1000)};
          default: {apb_paddr, apb_pwdata} <= {16'h1200, $urandom};
        endcase
      end
    end else if (!apb_penable) begin
      apb_penable <= 1'b1;
    end else if (u_cfg.s_apb_pready) begin
      apb_psel <= 1'b0;
      apb_penable <= 1'b0;
    end
  end

  // Keep the local reset inside the settle time
  always @(posedge clk) begin
    local_rst <= {one_in(2), one_in(2)};
  end

  assign local_rst_in = local_rst & settle;

  // Invert the chosen bits of one copy at the edge, as the proof script does
  always @(posedge clk) begin
    flip_copy = upset_copy;
    flip_bits = upset_bits;
    if (tmr_rst_n && flip_bits != 4'h0) begin
      #1;
      case (flip_copy)
        2'd0: u_tmr.u_dut.copy0_reg = u_tmr.u_dut.copy0_reg ^ flip_bits;
        2'd1: u_tmr.u_dut.copy1_reg = u_tmr.u_dut.copy1_reg ^ flip_bits;
        default: u_tmr.u_dut.copy2_reg = u_tmr.u_dut.copy2_reg ^ flip_bits;
      endcase
    end
  end

  // Count what the run exercised, so a quiet run cannot pass
  integer decisions[0:1];
  integer peak_level[0:1];
  integer watch_resets[0:N_WATCH-1];
  integer upsets;
  integer snapshots;
  integer active_changes;

  initial begin
    for (i = 0; i < 2; i = i + 1) begin
      decisions[i]  = 0;
      peak_level[i] = 0;
    end
    for (i = 0; i < N_WATCH; i = i + 1) watch_resets[i] = 0;
    upsets = 0;
    snapshots = 0;
    active_changes = 0;
  end

  always @(posedge clk) begin
    if (g_trigger[0].u_harness.decide_stb) decisions[0] = decisions[0] + 1;
    if (g_trigger[1].u_harness.decide_stb) decisions[1] = decisions[1] + 1;
    if (g_trigger[0].u_harness.rst_n && g_trigger[0].u_harness.level > peak_level[0])
      peak_level[0] = g_trigger[0].u_harness.level;
    if (g_trigger[1].u_harness.rst_n && g_trigger[1].u_harness.level > peak_level[1])
      peak_level[1] = g_trigger[1].u_harness.level;
    if (g_watch[0].u_harness.rst_rise) watch_resets[0] = watch_resets[0] + 1;
    if (g_watch[1].u_harness.rst_rise) watch_resets[1] = watch_resets[1] + 1;
    if (g_watch[2].u_harness.rst_rise) watch_resets[2] = watch_resets[2] + 1;
    if (g_watch[3].u_harness.rst_rise) watch_resets[3] = watch_resets[3] + 1;
    if (tmr_rst_n && upset_bits != 4'h0) upsets = upsets + 1;
    if (count_rst_n && snapshot) snapshots = snapshots + 1;
    if (u_cfg.started_reg && u_cfg.changed) active_changes = active_changes + 1;
  end

  // Run, report progress and give the verdict
  initial begin
    if (!$value$plusargs("cycles=%d", cycles)) cycles = 20000;
    $display("props_tb: %0d cycles, trigger latency %0d and %0d, window %0d and %0d", cycles,
             latency[7:0], latency[15:8], window[5:0], window[11:6]);
    for (cycle = 0; cycle < cycles; cycle = cycle + 1) begin
      @(posedge clk);
      if (cycle % 5000 == 4999) $display("props_tb: cycle %0d", cycle + 1);
    end

    $display("props_tb: decisions %0d and %0d, peak queue level %0d and %0d", decisions[0],
             decisions[1], peak_level[0], peak_level[1]);
    $display("props_tb: watchdog resets %0d %0d %0d %0d, register upsets %0d, snapshots %0d",
             watch_resets[0], watch_resets[1], watch_resets[2], watch_resets[3], upsets, snapshots);
    $display("props_tb: active configuration changes %0d", active_changes);

    if (decisions[0] < 10 || decisions[1] < 100 || peak_level[1] < 120 || watch_resets[3] == 0 ||
        watch_resets[0] < 10 || upsets < 100 || snapshots < 10 || active_changes < 5) begin
      $display("FAIL formal_props_teamsim: the run did not reach every property");
    end else begin
      $display("PASS formal_props_teamsim");
    end
    $finish;
  end

endmodule
