// Configuration unit testbench

`timescale 1ns / 1ps
`include "tk_defs.vh"

module tb_cfg;

  localparam N_TILES = 96;
  localparam N_TOWERS = 16;
  localparam N_CORES = 16;
  localparam N_OUT = 16;
  localparam N_ENG = 16;
  localparam N_RO = 2 * N_TILES;
  localparam longint MAX_CYCLES = 200000;

  `include "tb_cfg_model.svh"

  // Clock, reset and cycle count
  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  longint cycle = 0;
  longint elapsed = 0;

  always #5 clk = ~clk;

  // APB
  reg psel = 0, penable = 0, pwrite = 0;
  reg  [15:0] paddr = 0;
  reg  [31:0] pwdata = 0;
  reg  [ 3:0] pstrb = 0;
  wire [31:0] prdata;
  wire pready, pslverr;

  // Unit environment
  reg [`TK_N_UNITS-1:0] unit_rst = 0;
  reg window_busy = 0, in_flight = 0, mask_request = 0, safe_request = 0, flywheel = 0;

  // Hold a raised mask request until a copy step applies it, as the health monitor does
  reg mask_held = 0;
  wire mask_request_level = mask_request | mask_held;
  always @(posedge clk) begin
    if (!rst_n) mask_held <= 1'b0;
    else if (mask_apply) mask_held <= 1'b0;
    else if (mask_request) mask_held <= 1'b1;
  end
  reg [47:0] snap_elapsed, snap_live, snap_dead, snap_time;
  reg [31:0] event_number = 0;
  reg [5*32-1:0] class_counts;
  reg [N_ENG*32-1:0] eng_fired_counts, eng_passed_counts;
  reg [N_ENG*16-1:0] presc_counts;
  reg [31:0] spike_overflow_count, tmr_mismatch_count;
  reg [15:0] pps_early_count, pps_step_count;
  reg [N_TOWERS-1:0] link_locked, tower_known;
  reg [N_TOWERS*4-1:0] fe_flags;
  reg [N_TOWERS*16-1:0] link_crc, link_sync, link_seq, link_loss;
  reg fault_valid;
  reg [3:0] fault_unit, fault_cause;
  reg [47:0] fault_time, masklog_time;
  reg [5:0] fault_level, masklog_level;
  reg [15:0] fault_overflow, wd_resets, masklog_overflow;
  reg [`TK_N_ECC_STORES*16-1:0] ecc_counts;
  reg masklog_valid, masklog_new;
  reg [7:0] masklog_readout;
  reg [2:0] masklog_cause;
  reg [N_RO-1:0] hm_hot, hm_dead, hm_stuck, hm_automask, ro_mask;
  reg rate_ack = 0;
  reg [23:0] rate_data = 0;
  reg l1_ack = 0, l1_err = 0, l2_ack = 0, l2_err = 0;
  reg [55:0] l1_rdata = 0, l2_rdata = 0;
  reg [1:0] l1_status = 0, l2_status = 0;
  reg [15:0] l1_corr, l1_unc, l2_corr, l2_unc;
  reg [N_CORES-1:0] l1_invalid;
  reg [  N_OUT-1:0] l2_invalid;

  wire commit_inhibit, flush, mask_apply, nn_hold, safe_mode, irq_enable, snapshot;
  wire ecc_fault, crc_fault, fault_pop, masklog_pop, rate_req, wt_req, wt_write, heartbeat;
  wire tmr_mismatch;
  wire [ 7:0] rate_addr;
  wire [10:0] wt_addr;
  wire [55:0] wt_wdata;

  wire [ 1:0] cfg_mode;
  wire [ 7:0] cfg_latency;
  wire [5:0] cfg_window, cfg_acd, cfg_tkr, cfg_cal;
  wire [3:0] cfg_ab;
  wire cfg_merge_or;
  wire [6:0] cfg_policy;
  wire [23:0] cfg_cal_period;
  wire [N_TOWERS-1:0] cfg_pattern;
  wire [26:0] cfg_nominal;
  wire [23:0] cfg_tolerance;
  wire [15:0] cfg_hm_window;
  wire [23:0] cfg_hot_on, cfg_hot_off, cfg_dead_on, cfg_dead_off, cfg_stuck;
  wire cfg_automask;
  wire [3:0] cfg_wd_limit;
  wire [23:0] cfg_wd_window;
  wire [`TK_N_UNITS*16-1:0] cfg_wd_timeout;
  wire [7:0] cfg_cal_low, cfg_cal_high;
  wire [5:0] cfg_opener;
  wire [N_ENG-1:0] cfg_eng_enable;
  wire [15:0] cfg_deadtime;
  wire [N_ENG*16-1:0] cfg_prescale;
  wire [N_ENG*32-1:0] cfg_require, cfg_forbid;
  wire [N_CORES*16-1:0] cfg_core_thr, cfg_core_reset;
  wire [N_CORES*4-1:0] cfg_core_leak, cfg_core_refr;
  wire [15:0] cfg_l2_thr, cfg_l2_reset;
  wire [3:0] cfg_l2_leak, cfg_l2_refr;
  wire [N_TOWERS*6-1:0] cfg_tower_delay;
  wire [N_TILES*6-1:0] cfg_tile_delay;
  wire [N_TILES*N_TOWERS-1:0] cfg_veto_map;
  wire [N_RO*4-1:0] cfg_ro_width;
  wire [N_RO*6-1:0] cfg_ro_holdoff;
  wire [N_RO*2-1:0] cfg_ro_override;

  tk_cfg #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) dut (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .local_rst_i           (local_rst),
      .s_apb_psel            (psel),
      .s_apb_penable         (penable),
      .s_apb_pwrite          (pwrite),
      .s_apb_paddr           (paddr),
      .s_apb_pwdata          (pwdata),
      .s_apb_pstrb           (pstrb),
      .s_apb_pprot           (3'd0),
      .s_apb_prdata          (prdata),
      .s_apb_pready          (pready),
      .s_apb_pslverr         (pslverr),
      .timebase_i            (elapsed[15:0]),
      .flywheel_i            (flywheel),
      .unit_rst_i            (unit_rst),
      .window_busy_i         (window_busy),
      .events_in_flight_i    (in_flight),
      .mask_request_i        (mask_request_level),
      .safe_request_i        (safe_request),
      .commit_inhibit_o      (commit_inhibit),
      .flush_o               (flush),
      .mask_apply_o          (mask_apply),
      .nn_hold_o             (nn_hold),
      .safe_mode_o           (safe_mode),
      .irq_enable_o          (irq_enable),
      .snapshot_o            (snapshot),
      .ecc_fault_o           (ecc_fault),
      .crc_fault_o           (crc_fault),
      .cfg_mode_o            (cfg_mode),
      .cfg_latency_o         (cfg_latency),
      .cfg_window_o          (cfg_window),
      .cfg_acd_stretch_o     (cfg_acd),
      .cfg_tkr_stretch_o     (cfg_tkr),
      .cfg_cal_stretch_o     (cfg_cal),
      .cfg_ab_window_o       (cfg_ab),
      .cfg_merge_or_o        (cfg_merge_or),
      .cfg_policy_o          (cfg_policy),
      .cfg_cal_period_o      (cfg_cal_period),
      .cfg_pattern_mask_o    (cfg_pattern),
      .cfg_time_nominal_o    (cfg_nominal),
      .cfg_time_tolerance_o  (cfg_tolerance),
      .cfg_hm_window_o       (cfg_hm_window),
      .cfg_hm_hot_on_o       (cfg_hot_on),
      .cfg_hm_hot_off_o      (cfg_hot_off),
      .cfg_hm_dead_on_o      (cfg_dead_on),
      .cfg_hm_dead_off_o     (cfg_dead_off),
      .cfg_hm_stuck_o        (cfg_stuck),
      .cfg_automask_en_o     (cfg_automask),
      .cfg_wd_limit_o        (cfg_wd_limit),
      .cfg_wd_window_o       (cfg_wd_window),
      .cfg_wd_timeout_o      (cfg_wd_timeout),
      .cfg_cal_low_o         (cfg_cal_low),
      .cfg_cal_high_o        (cfg_cal_high),
      .cfg_opener_en_o       (cfg_opener),
      .cfg_eng_enable_o      (cfg_eng_enable),
      .cfg_deadtime_o        (cfg_deadtime),
      .cfg_prescale_o        (cfg_prescale),
      .cfg_eng_require_o     (cfg_require),
      .cfg_eng_forbid_o      (cfg_forbid),
      .cfg_core_threshold_o  (cfg_core_thr),
      .cfg_core_reset_o      (cfg_core_reset),
      .cfg_core_leak_o       (cfg_core_leak),
      .cfg_core_refractory_o (cfg_core_refr),
      .cfg_l2_threshold_o    (cfg_l2_thr),
      .cfg_l2_reset_o        (cfg_l2_reset),
      .cfg_l2_leak_o         (cfg_l2_leak),
      .cfg_l2_refractory_o   (cfg_l2_refr),
      .cfg_tower_delay_o     (cfg_tower_delay),
      .cfg_tile_delay_o      (cfg_tile_delay),
      .cfg_veto_map_o        (cfg_veto_map),
      .cfg_ro_width_o        (cfg_ro_width),
      .cfg_ro_holdoff_o      (cfg_ro_holdoff),
      .cfg_ro_override_o     (cfg_ro_override),
      .snap_elapsed_i        (snap_elapsed),
      .snap_live_i           (snap_live),
      .snap_dead_i           (snap_dead),
      .snap_time_i           (snap_time),
      .event_number_i        (event_number),
      .class_counts_i        (class_counts),
      .eng_fired_counts_i    (eng_fired_counts),
      .eng_passed_counts_i   (eng_passed_counts),
      .presc_counts_i        (presc_counts),
      .spike_overflow_count_i(spike_overflow_count),
      .pps_early_count_i     (pps_early_count),
      .pps_step_count_i      (pps_step_count),
      .tmr_mismatch_count_i  (tmr_mismatch_count),
      .link_locked_i         (link_locked),
      .tower_known_i         (tower_known),
      .fe_flags_i            (fe_flags),
      .link_crc_errors_i     (link_crc),
      .link_sync_errors_i    (link_sync),
      .link_seq_errors_i     (link_seq),
      .link_lock_losses_i    (link_loss),
      .fault_valid_i         (fault_valid),
      .fault_unit_i          (fault_unit),
      .fault_cause_i         (fault_cause),
      .fault_time_i          (fault_time),
      .fault_level_i         (fault_level),
      .fault_overflow_i      (fault_overflow),
      .wd_reset_count_i      (wd_resets),
      .upset_count_i         ('0),
      .ecc_counts_i          (ecc_counts),
      .fault_uncorr_i        (1'b0),
      .masklog_uncorr_i      (1'b0),
      .fault_pop_o           (fault_pop),
      .masklog_valid_i       (masklog_valid),
      .masklog_readout_i     (masklog_readout),
      .masklog_new_mask_i    (masklog_new),
      .masklog_cause_i       (masklog_cause),
      .masklog_time_i        (masklog_time),
      .masklog_level_i       (masklog_level),
      .masklog_overflow_i    (masklog_overflow),
      .masklog_pop_o         (masklog_pop),
      .hm_hot_i              (hm_hot),
      .hm_dead_i             (hm_dead),
      .hm_stuck_i            (hm_stuck),
      .hm_automask_i         (hm_automask),
      .ro_mask_i             (ro_mask),
      .rate_rd_req_o         (rate_req),
      .rate_rd_addr_o        (rate_addr),
      .rate_rd_ack_i         (rate_ack),
      .rate_rd_data_i        (rate_data),
      .wt_req_o              (wt_req),
      .wt_write_o            (wt_write),
      .wt_addr_o             (wt_addr),
      .wt_wdata_o            (wt_wdata),
      .l1_wt_ack_i           (l1_ack),
      .l1_wt_err_i           (l1_err),
      .l1_wt_rdata_i         (l1_rdata),
      .l1_wt_status_i        (l1_status),
      .l2_wt_ack_i           (l2_ack),
      .l2_wt_err_i           (l2_err),
      .l2_wt_rdata_i         (l2_rdata),
      .l2_wt_status_i        (l2_status),
      .l1_corrected_i        (l1_corr),
      .l1_uncorrectable_i    (l1_unc),
      .l2_corrected_i        (l2_corr),
      .l2_uncorrectable_i    (l2_unc),
      .l1_invalid_i          (l1_invalid),
      .l2_invalid_i          (l2_invalid),
      .heartbeat_o           (heartbeat),
      .tmr_mismatch_o        (tmr_mismatch)
  );

  // Results
  string test_name = "cfg";
  int failures = 0;
  string first_failure = "";
  bit [31:0] rng = 32'h1234_5678;

  task automatic fail(string msg);
    if (failures == 0) first_failure = msg;
    failures++;
    $display("[%0d] ERROR %s", cycle, msg);
  endtask

  function automatic bit [31:0] rand32();
    rng ^= rng << 13;
    rng ^= rng >> 17;
    rng ^= rng << 5;
    return rng;
  endfunction

  function automatic int below(int n);
    return int'(rand32() % n);
  endfunction

  // Shadow and active images of the model
  bit [31:0] shadow_img[WORDS];
  bit [31:0] active_img[WORDS];
  bit [31:0] default_img[WORDS];
  int host_commits = 0;
  int mask_updates = 0;
  bit model_safe = 0;

  function automatic bit [31:0] word_addr(int i);
    return 32'h1000 + 4 * i;
  endfunction

  // Commit sequence monitor
  longint seq_rise = -1, seq_drained = -1, seq_flush = -1, seq_fall = -1;
  int seq_count = 0, flush_count = 0, apply_count = 0, crc_faults = 0, ecc_faults = 0;
  bit [31:0] flush_elapsed = 0;
  bit inhibit_prev = 0;
  bit expect_crc_fault = 0;
  longint last_heartbeat = 0;
  int heartbeat_gap_max = 0;
  bit stuck_expected = 0;

  wire [8191:0] cfg_view_a = {
    cfg_mode,
    cfg_latency,
    cfg_window,
    cfg_acd,
    cfg_tkr,
    cfg_cal,
    cfg_ab,
    cfg_merge_or,
    cfg_policy,
    cfg_cal_period,
    cfg_pattern,
    cfg_nominal,
    cfg_tolerance,
    cfg_hm_window,
    cfg_hot_on,
    cfg_hot_off,
    cfg_dead_on,
    cfg_dead_off,
    cfg_stuck,
    cfg_automask,
    cfg_wd_limit,
    cfg_wd_window,
    cfg_wd_timeout,
    cfg_cal_low,
    cfg_cal_high,
    cfg_opener,
    cfg_eng_enable,
    cfg_deadtime,
    cfg_prescale,
    cfg_require,
    cfg_forbid,
    cfg_core_thr,
    cfg_core_reset,
    cfg_core_leak,
    cfg_core_refr,
    cfg_l2_thr,
    cfg_l2_reset,
    cfg_l2_leak,
    cfg_l2_refr,
    cfg_tower_delay,
    cfg_tile_delay,
    nn_hold
  };
  wire [4095:0] cfg_view_b = {cfg_veto_map, cfg_ro_width, cfg_ro_holdoff, cfg_ro_override};
  reg [8191:0] view_a_prev;
  reg [4095:0] view_b_prev;
  bit view_valid = 0;
  bit allow_view_change = 0;
  bit nn_hold_written = 0;

  always @(posedge clk) begin
    if (!rst_n) begin
      last_heartbeat = cycle;
      elapsed <= 0;
      inhibit_prev <= 0;
      view_valid <= 0;
    end else begin
      elapsed <= elapsed + 1;
      event_number <= event_number + 1;

      // Sequence order: inhibit, drain, copy, one flush, settle of 128
      if (commit_inhibit && !inhibit_prev) begin
        seq_rise = cycle;
        seq_drained = -1;
        seq_flush = -1;
        seq_count++;
      end
      if (commit_inhibit && seq_drained < 0 && cycle >= seq_rise + 2 && !window_busy && !in_flight)
        seq_drained = cycle;
      if (flush) begin
        if (!commit_inhibit) fail("flush_o outside the inhibit");
        if (seq_drained < 0) fail("flush_o before the drain ended");
        if (seq_flush >= 0) fail("second flush_o in one sequence");
        seq_flush = cycle;
        flush_count++;
        flush_elapsed = elapsed[31:0];
      end
      if (mask_apply) begin
        apply_count++;
        if (!commit_inhibit || seq_drained < 0 || seq_drained >= cycle || seq_flush >= 0)
          fail("mask_apply_o outside the copy step");
      end
      if (!commit_inhibit && inhibit_prev) begin
        seq_fall = cycle;
        if (seq_flush < 0) fail("inhibit fell without a flush");
        else if (cycle != seq_flush + 129)
          fail($sformatf("inhibit fell %0d cycles after the flush, not 129", cycle - seq_flush));
      end

      // The active set changes only in the copy step
      if (view_valid && !allow_view_change &&
          (cfg_view_a[8191:1] != view_a_prev[8191:1] || cfg_view_b != view_b_prev)) begin
        if (!(inhibit_prev && seq_drained >= 0 && seq_drained < cycle && seq_flush < 0))
          fail("active set changed outside the copy step");
      end
      view_valid <= 1;
      if (crc_fault) begin
        crc_faults++;
        if (!expect_crc_fault) fail("unexpected crc_fault_o");
      end
      if (ecc_fault) ecc_faults++;
      if (local_rst) last_heartbeat = cycle;
      if (heartbeat) begin
        if (cycle - last_heartbeat > heartbeat_gap_max)
          heartbeat_gap_max = int'(cycle - last_heartbeat);
        last_heartbeat = cycle;
      end
      inhibit_prev <= commit_inhibit;
    end
    view_a_prev <= cfg_view_a;
    view_b_prev <= cfg_view_b;
    cycle <= cycle + 1;
    if (cycle > MAX_CYCLES) begin
      $display("FAIL %s: watchdog at cycle %0d", test_name, cycle);
      $finish;
    end
  end

  // Health monitor memory and weight layers
  int rate_delay = 2;
  always @(posedge clk) begin
    rate_ack <= 1'b0;
    if (rate_req && !rate_ack) begin
      if (rate_delay == 0) begin
        rate_ack  <= 1'b1;
        rate_data <= {8'hA5, rate_addr, ~rate_addr};
        rate_delay = 2 + below(4);
      end else rate_delay--;
    end
  end

  int wt_delay = 3;
  bit wt_force_err = 0;
  int wt_requests = 0;

  // Rows kept by the layers when the upset tests ask for them
  bit wt_store = 0;
  bit [55:0] wt_rows[bit [10:0]];
  always @(posedge clk) begin
    l1_ack <= 0;
    l2_ack <= 0;
    l1_err <= 0;
    l2_err <= 0;
    if (wt_req && !l1_ack && !l2_ack) begin
      if (wt_delay == 0) begin
        wt_requests++;
        if (wt_addr[10]) begin
          l2_ack <= 1;
          l2_err <= wt_force_err | (wt_write & !nn_hold);
          l2_rdata <= wt_store ? (wt_rows.exists(wt_addr) ? wt_rows[wt_addr] : 56'd0) :
              {wt_addr, 45'h1_2345_6789};
          l2_status <= 2'b01;
        end else begin
          l1_ack <= 1;
          l1_err <= wt_force_err | (wt_write & !nn_hold);
          l1_rdata <= wt_store ? (wt_rows.exists(wt_addr) ? wt_rows[wt_addr] : 56'd0) :
              {45'h0_ABCD_EF01, wt_addr};
          l1_status <= 2'b10;
        end
        wt_delay = 3 + below(8);
      end else wt_delay--;
    end
  end

  // APB master
  longint last_done = 0;
  int last_waits = 0;
  bit pulse_mask_at_access = 0, pulse_safe_at_access = 0;

  task automatic apb(input bit wr, input [15:0] a, input [31:0] d, input [3:0] s, output [31:0] rd,
                     output bit err);
    int waits = 0;
    psel = 1;
    penable = 0;
    pwrite = wr;
    paddr = a;
    pwdata = d;
    pstrb = wr ? s : 4'h0;
    @(posedge clk);
    #1;
    penable = 1;
    if (pulse_mask_at_access) mask_request = 1;
    if (pulse_safe_at_access) safe_request = 1;
    forever begin
      if (pready) break;
      @(posedge clk);
      #1;
      mask_request = 0;
      safe_request = 0;
      waits++;
      if (waits > 5000) begin
        fail($sformatf("APB access to %h never completed", a));
        break;
      end
    end
    if (waits == 0) fail("access completed without a wait state");
    rd = prdata;
    err = pslverr;
    last_done = cycle;
    last_waits = waits;
    @(posedge clk);
    #1;
    psel = 0;
    penable = 0;
    mask_request = 0;
    safe_request = 0;
  endtask

  task automatic wr(input [15:0] a, input [31:0] d, input bit expect_err = 0);
    bit [31:0] rd;
    bit err;
    apb(1, a, d, 4'hF, rd, err);
    if (err != expect_err)
      fail($sformatf("write %h: PSLVERR %0d, expected %0d", a, err, expect_err));
    if (!err && a >= 16'h1000 && a < 16'h1700)
      shadow_img[(a-16'h1000)/4] = d & model_mask((a - 16'h1000) / 4);
  endtask

  task automatic rd_check(input [15:0] a, input [31:0] expected, input bit expect_err = 0);
    bit [31:0] rd;
    bit err;
    apb(0, a, 0, 4'h0, rd, err);
    if (err != expect_err)
      fail($sformatf("read %h: PSLVERR %0d, expected %0d", a, err, expect_err));
    else if (!err && rd !== expected) fail($sformatf("read %h: %h, expected %h", a, rd, expected));
  endtask

  task automatic rd_value(input [15:0] a, output [31:0] value);
    bit err;
    apb(0, a, 0, 4'h0, value, err);
    if (err) fail($sformatf("read %h failed", a));
  endtask

  // Expected output fields of the active image
  task automatic check_outputs(string where);
    int m = active_img[0][1:0];
    bit [31:0] c0 = active_img['h40+2*m], c1 = active_img['h41+2*m];
    bit ok = 1;
    ok &= cfg_mode == m && cfg_latency == active_img[1][7:0];
    ok &= {cfg_cal, cfg_tkr, cfg_acd, cfg_window} ==
        {active_img[2][29:24], active_img[2][21:16], active_img[2][13:8], active_img[2][5:0]};
    ok &= cfg_ab == active_img[3][3:0] && cfg_merge_or == active_img[3][8];
    ok &= cfg_policy == active_img[4][6:0] && cfg_cal_period == active_img[5][23:0];
    ok &= cfg_pattern == active_img[6][15:0] && cfg_nominal == active_img[7][26:0];
    ok &= cfg_tolerance == active_img[8][23:0] && cfg_hm_window == active_img[9][15:0];
    ok &= cfg_hot_on == active_img[10][23:0] && cfg_hot_off == active_img[11][23:0];
    ok &= cfg_dead_on == active_img[12][23:0] && cfg_dead_off == active_img[13][23:0];
    ok &= cfg_stuck == active_img[14][23:0] && cfg_automask == active_img[15][0];
    ok &= cfg_wd_limit == active_img[16][3:0] && cfg_wd_window == active_img[16][31:8];
    ok &= cfg_cal_low == c0[7:0] && cfg_cal_high == c0[15:8] && cfg_opener == c0[29:24];
    ok &= cfg_eng_enable == c1[15:0] && cfg_deadtime == c1[31:16];
    ok &= nn_hold == (!c0[16] || nn_hold_written);
    if (!ok) fail({where, ": global or per-mode field differs"});
    for (int u = 0; u < `TK_N_UNITS; u++)
      if (cfg_wd_timeout[16*u+:16] != active_img['hE0+u][15:0]) fail({where, ": WD_TIMEOUT"});
    for (int e = 0; e < N_ENG; e++) begin
      if (cfg_prescale[16*e+:16] != active_img['h60+8*m+e/2][16*(e%2)+:16])
        fail($sformatf("%s: prescale of engine %0d", where, e));
      if (cfg_require[32*e+:32] != active_img['h80+2*e] || cfg_forbid[32*e+:32] != active_img['h81+2*e])
        fail($sformatf("%s: masks of engine %0d", where, e));
    end
    for (int c = 0; c < N_CORES; c++)
      if ({cfg_core_reset[16*c+:16], cfg_core_thr[16*c+:16]} != active_img['hA0+2*c] ||
          cfg_core_leak[4*c+:4] != active_img['hA1+2*c][3:0] ||
          cfg_core_refr[4*c+:4] != active_img['hA1+2*c][11:8])
        fail($sformatf("%s: core %0d", where, c));
    if ({cfg_l2_reset, cfg_l2_thr} != active_img['hC0] || cfg_l2_leak != active_img['hC1][3:0] ||
        cfg_l2_refr != active_img['hC1][11:8])
      fail({where, ": layer 2"});
    for (int t = 0; t < N_TOWERS; t++)
      if (cfg_tower_delay[6*t+:6] != active_img['hD0+t][5:0]) fail({where, ": tower delay"});
    for (int t = 0; t < N_TILES; t++) begin
      bit [31:0] r = active_img['h100+2*t], mp = active_img['h101+2*t];
      if (cfg_ro_width[4*(2*t)+:4] != r[3:0] || cfg_ro_holdoff[6*(2*t)+:6] != r[9:4] ||
          cfg_ro_override[2*(2*t)+:2] != r[13:12] || cfg_ro_width[4*(2*t+1)+:4] != r[19:16] ||
          cfg_ro_holdoff[6*(2*t+1)+:6] != r[25:20] || cfg_ro_override[2*(2*t+1)+:2] != r[29:28])
        fail($sformatf("%s: readouts of tile %0d", where, t));
      if (cfg_tile_delay[6*t+:6] != mp[5:0] || cfg_veto_map[16*t+:16] != mp[31:16])
        fail($sformatf("%s: map of tile %0d", where, t));
    end
  endtask

  task automatic check_crc(string where);
    bit [31:0] value;
    rd_value(`TK_REG_CFG_CRC, value);
    if (value != crc32_image(active_img))
      fail($sformatf("%s: CFG_CRC %h, expected %h", where, value, crc32_image(active_img)));
  endtask

  task automatic wait_commit_idle();
    bit [31:0] status;
    do begin
      repeat (20) @(posedge clk);
      #1;
      rd_value(`TK_REG_STATUS, status);
    end while (status[0]);
  endtask

  // Write CTRL.COMMIT and follow the sequence to its end
  task automatic host_commit(input bit expect_refuse, input int refuse_index = 0,
                             input bit with_mask = 0);
    bit [31:0] status, count_before, count_after, commit_time;
    bit [31:0] requested[WORDS];
    int seq_before, flush_before, apply_before;
    wait_commit_idle();

    // Check the stimulus against the range check of the model
    if (!expect_refuse && first_refused(shadow_img) >= 0)
      fail($sformatf("stimulus: commit expected to pass with word %0h out of range",
                     first_refused(shadow_img)));
    seq_before   = seq_count;
    flush_before = flush_count;
    apply_before = apply_count;
    rd_value(`TK_REG_COMMIT_COUNT, count_before);
    requested = shadow_img;
    pulse_mask_at_access = with_mask;
    wr(`TK_REG_CTRL, {23'd0, irq_enable, 6'd0, nn_hold_written, 1'b1});
    pulse_mask_at_access = 0;
    wait_commit_idle();
    rd_value(`TK_REG_STATUS, status);
    rd_value(`TK_REG_COMMIT_COUNT, count_after);
    if (expect_refuse) begin
      if (!status[1] || status[24:16] != refuse_index)
        fail($sformatf("commit not refused at word %0h (STATUS %h)", refuse_index, status));
      if (seq_count != seq_before + (with_mask ? 1 : 0)) fail("refused commit inhibited windows");
      if (count_after[15:0] != count_before[15:0]) fail("refused commit counted");
    end else begin
      if (status[1]) fail($sformatf("commit refused at word %0h", status[24:16]));
      if (seq_count != seq_before + 1 || flush_count != flush_before + 1)
        fail("commit ran no single sequence");
      active_img = requested;
      model_safe = 0;
      if (count_after[15:0] != count_before[15:0] + 1) fail("host commit not counted");
      rd_value(`TK_REG_COMMIT_TIME, commit_time);
      if (commit_time != flush_elapsed)
        fail($sformatf("COMMIT_TIME %h, flush at %h", commit_time, flush_elapsed));
    end
    if (with_mask && (apply_count != apply_before + 1 || count_after[31:16] != count_before[31:16] + 1))
      fail("mask update not applied once");
    if (safe_mode != model_safe || status[2] != model_safe) fail("safe mode flag");
    check_outputs("after commit");
    check_crc("after commit");
  endtask

  // Reset the unit and the model
  task automatic do_reset();
    rst_n = 0;
    psel = 0;
    penable = 0;
    repeat (5) @(posedge clk);
    #1;
    rst_n = 1;
    shadow_img = default_img;
    active_img = default_img;
    host_commits = 0;
    model_safe = 0;
    nn_hold_written = 0;
  endtask

  // Random status inputs
  task automatic randomize_status();
    snap_elapsed = {rand32(), rand32()};
    snap_live = {rand32(), rand32()};
    snap_dead = {rand32(), rand32()};
    snap_time = {rand32(), rand32()};
    for (int k = 0; k < 5; k++) class_counts[32*k+:32] = rand32();
    for (int e = 0; e < N_ENG; e++) begin
      eng_fired_counts[32*e+:32] = rand32();
      eng_passed_counts[32*e+:32] = rand32();
      presc_counts[16*e+:16] = rand32();
    end
    spike_overflow_count = rand32();
    tmr_mismatch_count = rand32();
    {pps_early_count, pps_step_count} = rand32();
    {link_locked, tower_known} = rand32();
    fe_flags = {rand32(), rand32()};
    for (int t = 0; t < N_TOWERS; t++) {link_crc[16*t+:16], link_sync[16*t+:16]} = rand32();
    for (int t = 0; t < N_TOWERS; t++) {link_seq[16*t+:16], link_loss[16*t+:16]} = rand32();
    {fault_valid, fault_unit, fault_cause, fault_level, fault_overflow} = rand32();
    fault_time = {rand32(), rand32()};
    {wd_resets, masklog_overflow} = rand32();
    ecc_counts = 80'({rand32(), rand32(), rand32()});
    {masklog_valid, masklog_new, masklog_readout, masklog_cause, masklog_level} = rand32();
    masklog_time = {rand32(), rand32()};
    for (int k = 0; k < N_RO; k += 32) begin
      hm_hot[k+:32] = rand32();
      hm_dead[k+:32] = rand32();
      hm_stuck[k+:32] = rand32();
      hm_automask[k+:32] = rand32();
      ro_mask[k+:32] = rand32();
    end
    {l1_corr, l1_unc} = rand32();
    {l2_corr, l2_unc} = rand32();
    {l1_invalid, l2_invalid} = rand32();
  endtask

  `include "tb_cfg_tests.svh"
  `include "tb_cfg_scrub_tests.svh"
  `include "tb_cfg_harden_tests.svh"
  `include "tb_cfg_check_tests.svh"
  `include "tb_cfg_transfer_tests.svh"

  initial begin
    int seed = 1;
    if (!$value$plusargs("test=%s", test_name)) test_name = "cfg_regs";
    void'($value$plusargs("seed=%d", seed));
    void'($value$plusargs("upset_copies=%d", upset_copies));
    rng = 32'h9E37_79B9 ^ seed;
    for (int i = 0; i < WORDS; i++) default_img[i] = model_default(i) & model_mask(i);
    if (crc32_string("123456789") != 32'hCBF4_3926) fail("testbench CRC-32 is not zlib's");
    randomize_status();
    $display("[0] %s: seed %0d", test_name, seed);
    case (test_name)
      "cfg_regs": test_regs();
      "cfg_errors": test_errors();
      "cfg_commit": test_commit();
      "cfg_refuse": test_refuse();
      "cfg_safe": test_safe();
      "cfg_reset": test_reset();
      "cfg_upset": test_upset();
      "cfg_crc_fault": test_crc_fault();
      "cfg_random": test_random();
      "cfg_scrub": test_scrub();
      "cfg_scrub_meet": test_scrub_meet();
      "cfg_stuck": test_stuck();
      "cfg_flop_upset": test_flop_upset();
      "cfg_refuse_timing": test_refuse_timing();
      "cfg_apb_upset": test_apb_upset();
      "cfg_copy_upset": test_copy_upset();
      "cfg_check_upset": test_check_upset();
      "cfg_read_upset": test_read_upset();
      "cfg_reset_transfer": test_reset_transfer();
      default: fail({"unknown test ", test_name});
    endcase
    if (heartbeat_gap_max > 64 && !stuck_expected) fail($sformatf("heartbeat gap of %0d cycles", heartbeat_gap_max));
    if (failures == 0) $display("PASS %s", test_name);
    else begin
      $display("FAIL %s: %s (%0d errors)", test_name, first_failure, failures);
      $fatal(1);
    end
    $finish;
  end

endmodule
