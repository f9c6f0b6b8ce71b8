// Tiaki-TRG top level

`include "tk_defs.vh"

module tk_top #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_NPC    = `TK_N_NPC,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,

    input [2*N_TILES-1:0] readout_i,
    input [8*N_TOWERS-1:0] link_data_i,
    input pps_i,
    input [31:0] mission_time_i,
    input mission_time_valid_i,
    input busy_i,

    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`TK_APB_ADDR_W-1:0] s_apb_paddr,
    input [31:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    output [31:0] s_apb_prdata,
    output s_apb_pready,
    output s_apb_pslverr,

    output trigger_accept_o,

    output m_axis_tvalid,
    input m_axis_tready,
    output [31:0] m_axis_tdata,
    output m_axis_tlast,

    output fault_irq_o
);

  localparam N_RO = 2 * N_TILES;
  localparam N_SPK = N_TILES + (`TK_LAYERS + 2) * N_TOWERS;
  localparam N_L1 = N_CORES * N_NPC;
  localparam NU = `TK_N_UNITS;

  // Reset and supervision
  wire rst_sync_n;
  wire [NU-1:0] unit_rst;
  wire [NU-1:0] unit_settle;
  wire [NU-1:0] heartbeat;
  wire front_inhibit;
  wire [N_TOWERS-1:0] link_heartbeat;

  // Corrected triplet upsets by group
  wire [`TK_N_GROUPS-1:0] unit_mismatch;
  wire [N_TOWERS-1:0] link_mismatch;
  wire [`TK_N_GROUPS*`TK_UPSET_CNT_W-1:0] upset_count;

  // Time base and time tag
  wire [`TK_TIMEBASE_W-1:0] timebase;
  wire [`TK_TAG_W-1:0] time_tag;
  wire flywheel;
  wire [`TK_CNT_W-1:0] event_number;

  // Active configuration
  wire [`TK_MODE_W-1:0] cfg_mode;
  wire [`TK_LAT_W-1:0] cfg_latency;
  wire [`TK_WIN_W-1:0] cfg_window;
  wire [`TK_WIN_W-1:0] cfg_acd_stretch;
  wire [`TK_WIN_W-1:0] cfg_tkr_stretch;
  wire [`TK_WIN_W-1:0] cfg_cal_stretch;
  wire [`TK_AB_WIN_W-1:0] cfg_ab_window;
  wire cfg_merge_or;
  wire [`TK_FLAG_W-1:0] cfg_policy;
  wire [`TK_CAL_PERIOD_W-1:0] cfg_cal_period;
  wire [N_TOWERS-1:0] cfg_pattern_mask;
  wire [`TK_TAG_CYC_W-1:0] cfg_time_nominal;
  wire [23:0] cfg_time_tolerance;
  wire [`TK_HM_WINDOW_W-1:0] cfg_hm_window;
  wire [`TK_RATE_W-1:0] cfg_hm_hot_on;
  wire [`TK_RATE_W-1:0] cfg_hm_hot_off;
  wire [`TK_RATE_W-1:0] cfg_hm_dead_on;
  wire [`TK_RATE_W-1:0] cfg_hm_dead_off;
  wire [`TK_RATE_W-1:0] cfg_hm_stuck;
  wire cfg_automask_en;
  wire [`TK_WD_LIMIT_W-1:0] cfg_wd_limit;
  wire [`TK_WD_WINDOW_W-1:0] cfg_wd_window;
  wire [NU*`TK_WD_TIMEOUT_W-1:0] cfg_wd_timeout;
  wire [7:0] cfg_cal_low;
  wire [7:0] cfg_cal_high;
  wire [`TK_OPEN_W-1:0] cfg_opener_en;
  wire [N_ENG-1:0] cfg_eng_enable;
  wire [`TK_DEADTIME_W-1:0] cfg_deadtime;
  wire [N_ENG*`TK_PRESCALE_W-1:0] cfg_prescale;
  wire [N_ENG*`TK_COND_W-1:0] cfg_eng_require;
  wire [N_ENG*`TK_COND_W-1:0] cfg_eng_forbid;
  wire [N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_threshold;
  wire [N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_reset;
  wire [N_CORES*`TK_LEAK_W-1:0] cfg_core_leak;
  wire [N_CORES*`TK_REFR_W-1:0] cfg_core_refractory;
  wire [`TK_MEMBRANE_W-1:0] cfg_l2_threshold;
  wire [`TK_MEMBRANE_W-1:0] cfg_l2_reset;
  wire [`TK_LEAK_W-1:0] cfg_l2_leak;
  wire [`TK_REFR_W-1:0] cfg_l2_refractory;
  wire [N_TOWERS*`TK_DELAY_W-1:0] cfg_tower_delay;
  wire [N_TILES*`TK_DELAY_W-1:0] cfg_tile_delay;
  wire [N_TILES*N_TOWERS-1:0] cfg_veto_map;
  wire [N_RO*`TK_GLITCH_W-1:0] cfg_ro_width;
  wire [N_RO*`TK_HOLDOFF_W-1:0] cfg_ro_holdoff;
  wire [N_RO*`TK_OVR_W-1:0] cfg_ro_override;

  // Commit engine controls
  wire commit_inhibit;
  wire front_flush;
  wire front_restart;
  wire nn_hold;
  wire safe_mode;
  wire irq_enable;
  wire cnt_snapshot;
  wire mask_apply;
  wire mask_request;
  wire safe_request;
  wire cfg_ecc_fault;
  wire cfg_crc_fault;
  wire flight_ecc_fault;

  // Conditioner outputs
  wire [N_TILES-1:0] tile_hit;
  wire [N_TILES-1:0] tile_unavail;
  wire [N_RO-1:0] ro_pulse;
  wire [N_RO-1:0] ro_level;
  wire [N_RO-1:0] ro_mask;

  // Link receiver outputs
  wire [N_TOWERS-1:0] frame_stb;
  wire [N_TOWERS-1:0] tower_known;
  wire [N_TOWERS*8-1:0] tkr_x;
  wire [N_TOWERS*8-1:0] tkr_y;
  wire [N_TOWERS*8-1:0] cal_lo;
  wire [N_TOWERS*8-1:0] cal_hi;
  wire [N_TOWERS*`TK_FE_FLAGS_W-1:0] fe_flags;
  wire [N_TOWERS-1:0] link_locked;
  wire [N_TOWERS*`TK_LINK_CNT_W-1:0] link_crc_errors;
  wire [N_TOWERS*`TK_LINK_CNT_W-1:0] link_sync_errors;
  wire [N_TOWERS*`TK_LINK_CNT_W-1:0] link_seq_errors;
  wire [N_TOWERS*`TK_LINK_CNT_W-1:0] link_lock_losses;

  // Coincidence outputs
  wire evt_valid;
  wire [`TK_TIMEBASE_W-1:0] evt_t0;
  wire [`TK_FE_SUM_W-1:0] evt_summary;
  wire window_busy;
  wire [N_SPK-1:0] spike_in;

  // Neural path
  wire spk_valid;
  wire [N_SPK-1:0] spk_vec;
  wire spk_overflow;
  wire spk_held;
  wire [8:0] spk_drop_count;
  wire l1_valid;
  wire [N_L1-1:0] l1_spikes;
  wire [`TK_NNF_W-1:0] l1_flags;
  wire nn_valid;
  wire [N_OUT-1:0] nn_spikes;
  wire [`TK_NNF_W-1:0] nn_flags;
  wire l1_ecc_fault;
  wire l2_ecc_fault;
  wire [N_CORES-1:0] l1_invalid;
  wire [N_OUT-1:0] l2_invalid;
  wire [`TK_SMALL_CNT_W-1:0] l1_corrected;
  wire [`TK_SMALL_CNT_W-1:0] l1_uncorrectable;
  wire [`TK_SMALL_CNT_W-1:0] l2_corrected;
  wire [`TK_SMALL_CNT_W-1:0] l2_uncorrectable;

  // Weight access
  wire wt_req;
  wire wt_write;
  wire [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr;
  wire [`TK_ROW_DATA_W-1:0] wt_wdata;
  wire l1_wt_ack;
  wire l1_wt_err;
  wire [`TK_ROW_DATA_W-1:0] l1_wt_rdata;
  wire [1:0] l1_wt_status;
  wire l2_wt_ack;
  wire l2_wt_err;
  wire [`TK_ROW_DATA_W-1:0] l2_wt_rdata;
  wire [1:0] l2_wt_status;

  // Trigger outputs
  wire decide_stb;
  wire [`TK_CLASS_W-1:0] decide_class;
  wire [N_ENG-1:0] eng_fired;
  wire [N_ENG-1:0] eng_passed;
  wire [N_ENG-1:0] presc_step;
  wire [N_ENG-1:0] presc_pass;
  wire cycle_dead;
  wire events_in_flight;
  wire acc_stb;
  wire [`TK_SUM_W-1:0] acc_summary;
  wire [N_OUT-1:0] acc_neural;
  wire msg_room;

  // Counter values
  wire [`TK_CYCLE_CNT_W-1:0] snap_elapsed;
  wire [`TK_CYCLE_CNT_W-1:0] snap_live;
  wire [`TK_CYCLE_CNT_W-1:0] snap_dead;
  wire [`TK_TAG_W-1:0] snap_time;
  wire [`TK_N_CLASSES*`TK_CNT_W-1:0] class_counts;
  wire [N_ENG*`TK_CNT_W-1:0] eng_fired_counts;
  wire [N_ENG*`TK_CNT_W-1:0] eng_passed_counts;
  wire [N_ENG*`TK_PRESCALE_W-1:0] presc_counts;
  wire [`TK_CNT_W-1:0] spike_overflow_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_early_count;
  wire [`TK_SMALL_CNT_W-1:0] pps_step_count;
  wire [`TK_CNT_W-1:0] tmr_mismatch_count;

  // Health monitor status
  wire [N_RO-1:0] hm_hot;
  wire [N_RO-1:0] hm_dead;
  wire [N_RO-1:0] hm_stuck;
  wire [N_RO-1:0] hm_automask;
  wire rate_rd_req;
  wire [7:0] rate_rd_addr;
  wire rate_rd_ack;
  wire [`TK_RATE_W-1:0] rate_rd_data;
  wire masklog_pop;
  wire masklog_valid;
  wire [7:0] masklog_readout;
  wire masklog_new_mask;
  wire [2:0] masklog_cause;
  wire [`TK_TAG_W-1:0] masklog_time;
  wire [5:0] masklog_level;
  wire [`TK_SMALL_CNT_W-1:0] masklog_overflow;

  // Fault log
  wire fault_pop;
  wire fault_valid;
  wire [`TK_UNIT_W-1:0] fault_unit;
  wire [`TK_CAUSE_W-1:0] fault_cause;
  wire [`TK_TAG_W-1:0] fault_time;
  wire [5:0] fault_level;
  wire [`TK_SMALL_CNT_W-1:0] fault_overflow;
  wire [`TK_SMALL_CNT_W-1:0] wd_reset_count;

  // Synchronize the reset three times and vote, because one flipped
  // synchronizer flop would otherwise reset the whole block
  wire [2:0] rst_copy_n;

  genvar copy;
  generate
    for (copy = 0; copy < 3; copy = copy + 1) begin : g_reset_sync
      tk_reset_sync u_reset_sync (
          .clk    (clk),
          .rst_n_i(rst_n),
          .rst_n_o(rst_copy_n[copy])
      );
    end
  endgenerate

  assign rst_sync_n = (rst_copy_n[0] & rst_copy_n[1]) | (rst_copy_n[0] & rst_copy_n[2]) |
      (rst_copy_n[1] & rst_copy_n[2]);

  // Input conditioner
  tk_input_cond #(
      .N_TILES(N_TILES)
  ) u_input_cond (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .local_rst_i    (unit_rst[`TK_UNIT_COND]),
      .settle_i       (unit_settle[`TK_UNIT_COND]),
      .readout_i      (readout_i),
      .cfg_width_i    (cfg_ro_width),
      .cfg_holdoff_i  (cfg_ro_holdoff),
      .cfg_ab_window_i(cfg_ab_window),
      .cfg_merge_or_i (cfg_merge_or),
      .ro_mask_i      (ro_mask),
      .flush_i        (front_flush),
      .tile_hit_o     (tile_hit),
      .tile_unavail_o (tile_unavail),
      .ro_pulse_o     (ro_pulse),
      .ro_level_o     (ro_level),
      .heartbeat_o    (heartbeat[`TK_UNIT_COND]),
      .tmr_mismatch_o (unit_mismatch[`TK_UNIT_COND])
  );

  // Link receivers
  genvar tower;
  generate
    for (tower = 0; tower < N_TOWERS; tower = tower + 1) begin : g_link
      tk_link_rx u_link_rx (
          .clk          (clk),
          .rst_n        (rst_sync_n),
          .local_rst_i  (unit_rst[`TK_UNIT_LINK]),
          .settle_i     (unit_settle[`TK_UNIT_LINK]),
          .link_data_i  (link_data_i[8*tower+:8]),
          .frame_stb_o  (frame_stb[tower]),
          .tower_known_o(tower_known[tower]),
          .tkr_x_o      (tkr_x[8*tower+:8]),
          .tkr_y_o      (tkr_y[8*tower+:8]),
          .cal_lo_o     (cal_lo[8*tower+:8]),
          .cal_hi_o     (cal_hi[8*tower+:8]),
          .fe_flags_o   (fe_flags[`TK_FE_FLAGS_W*tower+:`TK_FE_FLAGS_W]),
          .locked_o     (link_locked[tower]),
          .crc_errors_o (link_crc_errors[`TK_LINK_CNT_W*tower+:`TK_LINK_CNT_W]),
          .sync_errors_o(link_sync_errors[`TK_LINK_CNT_W*tower+:`TK_LINK_CNT_W]),
          .seq_errors_o (link_seq_errors[`TK_LINK_CNT_W*tower+:`TK_LINK_CNT_W]),
          .lock_losses_o(link_lock_losses[`TK_LINK_CNT_W*tower+:`TK_LINK_CNT_W]),
          .heartbeat_o  (link_heartbeat[tower]),
          .tmr_mismatch_o(link_mismatch[tower])
      );
    end
  endgenerate

  // The link group beats only when every receiver does, so a receiver whose slot counter
  // slipped out of step makes the watchdog reset the whole group.
  assign heartbeat[`TK_UNIT_LINK] = &link_heartbeat;
  assign unit_mismatch[`TK_UNIT_LINK] = |link_mismatch;

  // Corrected memory errors, by store
  wire queue_corrected;
  wire [2:0] rate_corrected;
  wire flight_corrected;
  wire fault_scrubbed;
  wire masklog_scrubbed;
  wire [`TK_N_ECC_STORES*`TK_SMALL_CNT_W-1:0] ecc_counts;
  wire fault_mgr_mismatch;
  wire ecc_count_mismatch;

  // Channel health monitor
  wire masklog_uncorr;

  tk_health_mon #(
      .N_TILES(N_TILES)
  ) u_health_mon (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .local_rst_i       (unit_rst[`TK_UNIT_HEALTH]),
      .ro_pulse_i        (ro_pulse),
      .ro_level_i        (ro_level),
      .cond_settle_i     (unit_settle[`TK_UNIT_COND]),
      .timebase_i        (timebase),
      .time_tag_i        (time_tag),
      .cfg_window_i      (cfg_hm_window),
      .cfg_hot_on_i      (cfg_hm_hot_on),
      .cfg_hot_off_i     (cfg_hm_hot_off),
      .cfg_dead_on_i     (cfg_hm_dead_on),
      .cfg_dead_off_i    (cfg_hm_dead_off),
      .cfg_stuck_i       (cfg_hm_stuck),
      .cfg_automask_en_i (cfg_automask_en),
      .cfg_override_i    (cfg_ro_override),
      .mask_apply_i      (mask_apply),
      .mask_request_o    (mask_request),
      .ro_mask_o         (ro_mask),
      .hot_o             (hm_hot),
      .dead_o            (hm_dead),
      .stuck_o           (hm_stuck),
      .automask_o        (hm_automask),
      .rate_rd_req_i     (rate_rd_req),
      .rate_rd_addr_i    (rate_rd_addr),
      .rate_rd_ack_o     (rate_rd_ack),
      .rate_rd_data_o    (rate_rd_data),
      .masklog_pop_i     (masklog_pop),
      .masklog_valid_o   (masklog_valid),
      .masklog_readout_o (masklog_readout),
      .masklog_new_mask_o(masklog_new_mask),
      .masklog_cause_o   (masklog_cause),
      .masklog_time_o    (masklog_time),
      .masklog_level_o   (masklog_level),
      .masklog_overflow_o(masklog_overflow),
      .masklog_uncorr_o  (masklog_uncorr),
      .masklog_scrubbed_o(masklog_scrubbed),
      .rate_corrected_o  (rate_corrected),
      .heartbeat_o       (heartbeat[`TK_UNIT_HEALTH]),
      .tmr_mismatch_o    (unit_mismatch[`TK_UNIT_HEALTH])
  );

  // Alignment and coincidence
  tk_coinc #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS)
  ) u_coinc (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .local_rst_i       (unit_rst[`TK_UNIT_COINC]),
      .settle_i          (unit_settle[`TK_UNIT_COINC]),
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
      .unit_inhibit_i    (front_inhibit),
      .flush_i           (front_flush),
      .restart_i         (front_restart),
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
      .heartbeat_o       (heartbeat[`TK_UNIT_COINC]),
      .tmr_mismatch_o    (unit_mismatch[`TK_UNIT_COINC])
  );

  // Spike encoder
  tk_spike_enc #(
      .N_SPK(N_SPK)
  ) u_spike_enc (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .local_rst_i   (unit_rst[`TK_UNIT_SPIKE]),
      .settle_i      (unit_settle[`TK_UNIT_SPIKE]),
      .spike_in_i    (spike_in),
      .timebase_i    (timebase),
      .hold_i        (nn_hold),
      .flush_i       (front_flush),
      .spk_valid_o   (spk_valid),
      .spk_vec_o     (spk_vec),
      .spk_overflow_o(spk_overflow),
      .spk_held_o    (spk_held),
      .drop_count_o  (spk_drop_count),
      .heartbeat_o   (heartbeat[`TK_UNIT_SPIKE]),
      .tmr_mismatch_o(unit_mismatch[`TK_UNIT_SPIKE])
  );

  // Layer-1 array
  tk_neuron_l1 #(
      .N_SPK  (N_SPK),
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC)
  ) u_neuron_l1 (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .local_rst_i          (unit_rst[`TK_UNIT_L1]),
      .settle_i             (unit_settle[`TK_UNIT_L1]),
      .timebase_i           (timebase),
      .hold_i               (nn_hold),
      .flush_i              (front_flush),
      .spk_valid_i          (spk_valid),
      .spk_vec_i            (spk_vec),
      .spk_overflow_i       (spk_overflow),
      .spk_held_i           (spk_held),
      .cfg_threshold_i      (cfg_core_threshold),
      .cfg_reset_i          (cfg_core_reset),
      .cfg_leak_i           (cfg_core_leak),
      .cfg_refractory_i     (cfg_core_refractory),
      .wt_req_i             (wt_req),
      .wt_write_i           (wt_write),
      .wt_addr_i            (wt_addr),
      .wt_wdata_i           (wt_wdata),
      .wt_ack_o             (l1_wt_ack),
      .wt_err_o             (l1_wt_err),
      .wt_rdata_o           (l1_wt_rdata),
      .wt_status_o          (l1_wt_status),
      .l1_valid_o           (l1_valid),
      .l1_spikes_o          (l1_spikes),
      .l1_flags_o           (l1_flags),
      .core_invalid_o       (l1_invalid),
      .ecc_fault_o          (l1_ecc_fault),
      .corrected_count_o    (l1_corrected),
      .uncorrectable_count_o(l1_uncorrectable),
      .heartbeat_o          (heartbeat[`TK_UNIT_L1]),
      .tmr_mismatch_o       (unit_mismatch[`TK_UNIT_L1])
  );

  // Layer 2 and readout
  tk_neuron_l2 #(
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC),
      .N_OUT  (N_OUT)
  ) u_neuron_l2 (
      .clk                  (clk),
      .rst_n                (rst_sync_n),
      .local_rst_i          (unit_rst[`TK_UNIT_L2]),
      .settle_i             (unit_settle[`TK_UNIT_L2]),
      .timebase_i           (timebase),
      .hold_i               (nn_hold),
      .flush_i              (front_flush),
      .l1_valid_i           (l1_valid),
      .l1_spikes_i          (l1_spikes),
      .l1_flags_i           (l1_flags),
      .cfg_threshold_i      (cfg_l2_threshold),
      .cfg_reset_i          (cfg_l2_reset),
      .cfg_leak_i           (cfg_l2_leak),
      .cfg_refractory_i     (cfg_l2_refractory),
      .wt_req_i             (wt_req),
      .wt_write_i           (wt_write),
      .wt_addr_i            (wt_addr),
      .wt_wdata_i           (wt_wdata),
      .wt_ack_o             (l2_wt_ack),
      .wt_err_o             (l2_wt_err),
      .wt_rdata_o           (l2_wt_rdata),
      .wt_status_o          (l2_wt_status),
      .nn_valid_o           (nn_valid),
      .nn_spikes_o          (nn_spikes),
      .nn_flags_o           (nn_flags),
      .out_invalid_o        (l2_invalid),
      .ecc_fault_o          (l2_ecc_fault),
      .corrected_count_o    (l2_corrected),
      .uncorrectable_count_o(l2_uncorrectable),
      .heartbeat_o          (heartbeat[`TK_UNIT_L2]),
      .tmr_mismatch_o       (unit_mismatch[`TK_UNIT_L2])
  );

  // Trigger engines and decision
  tk_trigger #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) u_trigger (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .local_rst_i       (unit_rst[`TK_UNIT_TRIGGER]),
      .settle_i          (unit_settle[`TK_UNIT_TRIGGER]),
      .out_settle_i      (unit_settle[`TK_UNIT_EVT_OUT]),
      .timebase_i        (timebase),
      .busy_i            (busy_i),
      .commit_inhibit_i  (commit_inhibit),
      .unit_inhibit_i    (front_inhibit),
      .msg_room_i        (msg_room),
      .evt_valid_i       (evt_valid),
      .evt_t0_i          (evt_t0),
      .evt_summary_i     (evt_summary),
      .nn_valid_i        (nn_valid),
      .nn_spikes_i       (nn_spikes),
      .nn_flags_i        (nn_flags),
      .presc_pass_i      (presc_pass),
      .cfg_latency_i     (cfg_latency),
      .cfg_window_i      (cfg_window),
      .cfg_eng_enable_i  (cfg_eng_enable),
      .cfg_eng_require_i (cfg_eng_require),
      .cfg_eng_forbid_i  (cfg_eng_forbid),
      .cfg_policy_i      (cfg_policy),
      .cfg_deadtime_i    (cfg_deadtime),
      .trigger_accept_o  (trigger_accept_o),
      .decide_stb_o      (decide_stb),
      .decide_class_o    (decide_class),
      .eng_fired_o       (eng_fired),
      .eng_passed_o      (eng_passed),
      .presc_step_o      (presc_step),
      .acc_stb_o         (acc_stb),
      .acc_summary_o     (acc_summary),
      .acc_neural_o      (acc_neural),
      .cycle_dead_o      (cycle_dead),
      .in_flight_o       (events_in_flight),
      .flight_ecc_fault_o(flight_ecc_fault),
      .flight_corrected_o(flight_corrected),
      .heartbeat_o       (heartbeat[`TK_UNIT_TRIGGER]),
      .tmr_mismatch_o    (unit_mismatch[`TK_UNIT_TRIGGER])
  );

  // Hardened counters and time tag
  tk_counters #(
      .N_ENG(N_ENG)
  ) u_counters (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .local_rst_i           (unit_rst[`TK_UNIT_COUNT]),
      .pps_i                 (pps_i),
      .mission_time_i        (mission_time_i),
      .mission_time_valid_i  (mission_time_valid_i),
      .cfg_time_nominal_i    (cfg_time_nominal),
      .cfg_time_tolerance_i  (cfg_time_tolerance),
      .cfg_prescale_i        (cfg_prescale),
      .cycle_dead_i          (cycle_dead),
      .decide_stb_i          (decide_stb),
      .decide_class_i        (decide_class),
      .eng_fired_i           (eng_fired),
      .eng_passed_i          (eng_passed),
      .presc_step_i          (presc_step),
      .spike_drop_i          (spk_drop_count),
      .snapshot_i            (cnt_snapshot),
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
      .eng_fired_counts_o    (eng_fired_counts),
      .eng_passed_counts_o   (eng_passed_counts),
      .presc_counts_o        (presc_counts),
      .spike_overflow_count_o(spike_overflow_count),
      .pps_early_count_o     (pps_early_count),
      .pps_step_count_o      (pps_step_count),
      .tmr_mismatch_count_o  (tmr_mismatch_count),
      .heartbeat_o           (heartbeat[`TK_UNIT_COUNT]),
      .tmr_mismatch_o        (unit_mismatch[`TK_UNIT_COUNT])
  );

  // Event output
  tk_evt_out #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) u_evt_out (
      .clk           (clk),
      .rst_n         (rst_sync_n),
      .local_rst_i   (unit_rst[`TK_UNIT_EVT_OUT]),
      .acc_stb_i     (acc_stb),
      .event_number_i(event_number),
      .time_tag_i    (time_tag),
      .fired_i       (eng_fired),
      .passed_i      (eng_passed),
      .neural_i      (acc_neural),
      .summary_i     (acc_summary),
      .mode_i        (cfg_mode),
      .latency_i     (cfg_latency),
      .msg_room_o    (msg_room),
      .m_axis_tvalid (m_axis_tvalid),
      .m_axis_tready (m_axis_tready),
      .m_axis_tdata  (m_axis_tdata),
      .m_axis_tlast  (m_axis_tlast),
      .queue_corrected_o(queue_corrected),
      .heartbeat_o   (heartbeat[`TK_UNIT_EVT_OUT]),
      .tmr_mismatch_o(unit_mismatch[`TK_UNIT_EVT_OUT])
  );

  // Watchdog and fault manager
  wire fault_uncorr;

  tk_fault_mgr u_fault_mgr (
      .clk               (clk),
      .rst_n             (rst_sync_n),
      .heartbeat_i       (heartbeat),
      .time_tag_i        (time_tag),
      .cfg_timeout_i     (cfg_wd_timeout),
      .cfg_limit_i       (cfg_wd_limit),
      .cfg_window_i      (cfg_wd_window),
      .irq_enable_i      (irq_enable),
      .cfg_ecc_fault_i   (cfg_ecc_fault),
      .cfg_crc_fault_i   (cfg_crc_fault),
      .l1_ecc_fault_i    (l1_ecc_fault),
      .l2_ecc_fault_i    (l2_ecc_fault),
      .flight_ecc_fault_i(flight_ecc_fault),
      .safe_mode_i       (safe_mode),
      .pop_i             (fault_pop),
      .unit_rst_o        (unit_rst),
      .unit_settle_o     (unit_settle),
      .front_inhibit_o   (front_inhibit),
      .safe_request_o    (safe_request),
      .fault_valid_o     (fault_valid),
      .fault_unit_o      (fault_unit),
      .fault_cause_o     (fault_cause),
      .fault_time_o      (fault_time),
      .fault_level_o     (fault_level),
      .fault_overflow_o  (fault_overflow),
      .reset_count_o     (wd_reset_count),
      .fault_uncorr_o    (fault_uncorr),
      .fault_scrubbed_o  (fault_scrubbed),
      .fault_irq_o       (fault_irq_o),
      .tmr_mismatch_o    (fault_mgr_mismatch)
  );

  // Count corrected memory words, in the fault group with the upset counts
  tk_ecc_count u_ecc_count (
      .clk            (clk),
      .rst_n          (rst_sync_n),
      .queue_i        (queue_corrected),
      .rate_i         (rate_corrected),
      .flight_i       (flight_corrected),
      .fault_i        (fault_scrubbed),
      .masklog_i      (masklog_scrubbed),
      .queue_count_o  (ecc_counts[0*`TK_SMALL_CNT_W+:`TK_SMALL_CNT_W]),
      .rate_count_o   (ecc_counts[1*`TK_SMALL_CNT_W+:`TK_SMALL_CNT_W]),
      .flight_count_o (ecc_counts[2*`TK_SMALL_CNT_W+:`TK_SMALL_CNT_W]),
      .fault_count_o  (ecc_counts[3*`TK_SMALL_CNT_W+:`TK_SMALL_CNT_W]),
      .masklog_count_o(ecc_counts[4*`TK_SMALL_CNT_W+:`TK_SMALL_CNT_W]),
      .mismatch_o     (ecc_count_mismatch)
  );

  assign unit_mismatch[`TK_GROUP_FAULT] = fault_mgr_mismatch || ecc_count_mismatch;

  // Count corrected upsets by group
  tk_upset_count u_upset_count (
      .clk       (clk),
      .rst_n     (rst_sync_n),
      .mismatch_i(unit_mismatch),
      .count_o   (upset_count)
  );

  // Configuration and APB slave
  tk_cfg #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_cfg (
      .clk                   (clk),
      .rst_n                 (rst_sync_n),
      .local_rst_i           (unit_rst[`TK_UNIT_CFG]),
      .s_apb_psel            (s_apb_psel),
      .s_apb_penable         (s_apb_penable),
      .s_apb_pwrite          (s_apb_pwrite),
      .s_apb_paddr           (s_apb_paddr),
      .s_apb_pwdata          (s_apb_pwdata),
      .s_apb_pstrb           (s_apb_pstrb),
      .s_apb_pprot           (s_apb_pprot),
      .s_apb_prdata          (s_apb_prdata),
      .s_apb_pready          (s_apb_pready),
      .s_apb_pslverr         (s_apb_pslverr),
      .timebase_i            (timebase),
      .flywheel_i            (flywheel),
      .unit_rst_i            (unit_rst),
      .window_busy_i         (window_busy),
      .events_in_flight_i    (events_in_flight),
      .mask_request_i        (mask_request),
      .safe_request_i        (safe_request),
      .commit_inhibit_o      (commit_inhibit),
      .flush_o               (front_flush),
      .restart_o             (front_restart),
      .mask_apply_o          (mask_apply),
      .nn_hold_o             (nn_hold),
      .safe_mode_o           (safe_mode),
      .irq_enable_o          (irq_enable),
      .snapshot_o            (cnt_snapshot),
      .ecc_fault_o           (cfg_ecc_fault),
      .crc_fault_o           (cfg_crc_fault),
      .cfg_mode_o            (cfg_mode),
      .cfg_latency_o         (cfg_latency),
      .cfg_window_o          (cfg_window),
      .cfg_acd_stretch_o     (cfg_acd_stretch),
      .cfg_tkr_stretch_o     (cfg_tkr_stretch),
      .cfg_cal_stretch_o     (cfg_cal_stretch),
      .cfg_ab_window_o       (cfg_ab_window),
      .cfg_merge_or_o        (cfg_merge_or),
      .cfg_policy_o          (cfg_policy),
      .cfg_cal_period_o      (cfg_cal_period),
      .cfg_pattern_mask_o    (cfg_pattern_mask),
      .cfg_time_nominal_o    (cfg_time_nominal),
      .cfg_time_tolerance_o  (cfg_time_tolerance),
      .cfg_hm_window_o       (cfg_hm_window),
      .cfg_hm_hot_on_o       (cfg_hm_hot_on),
      .cfg_hm_hot_off_o      (cfg_hm_hot_off),
      .cfg_hm_dead_on_o      (cfg_hm_dead_on),
      .cfg_hm_dead_off_o     (cfg_hm_dead_off),
      .cfg_hm_stuck_o        (cfg_hm_stuck),
      .cfg_automask_en_o     (cfg_automask_en),
      .cfg_wd_limit_o        (cfg_wd_limit),
      .cfg_wd_window_o       (cfg_wd_window),
      .cfg_wd_timeout_o      (cfg_wd_timeout),
      .cfg_cal_low_o         (cfg_cal_low),
      .cfg_cal_high_o        (cfg_cal_high),
      .cfg_opener_en_o       (cfg_opener_en),
      .cfg_eng_enable_o      (cfg_eng_enable),
      .cfg_deadtime_o        (cfg_deadtime),
      .cfg_prescale_o        (cfg_prescale),
      .cfg_eng_require_o     (cfg_eng_require),
      .cfg_eng_forbid_o      (cfg_eng_forbid),
      .cfg_core_threshold_o  (cfg_core_threshold),
      .cfg_core_reset_o      (cfg_core_reset),
      .cfg_core_leak_o       (cfg_core_leak),
      .cfg_core_refractory_o (cfg_core_refractory),
      .cfg_l2_threshold_o    (cfg_l2_threshold),
      .cfg_l2_reset_o        (cfg_l2_reset),
      .cfg_l2_leak_o         (cfg_l2_leak),
      .cfg_l2_refractory_o   (cfg_l2_refractory),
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
      .link_crc_errors_i     (link_crc_errors),
      .link_sync_errors_i    (link_sync_errors),
      .link_seq_errors_i     (link_seq_errors),
      .link_lock_losses_i    (link_lock_losses),
      .fault_valid_i         (fault_valid),
      .fault_unit_i          (fault_unit),
      .fault_cause_i         (fault_cause),
      .fault_time_i          (fault_time),
      .fault_level_i         (fault_level),
      .fault_overflow_i      (fault_overflow),
      .wd_reset_count_i      (wd_reset_count),
      .fault_uncorr_i        (fault_uncorr),
      .upset_count_i         (upset_count),
      .ecc_counts_i          (ecc_counts),
      .fault_pop_o           (fault_pop),
      .masklog_valid_i       (masklog_valid),
      .masklog_readout_i     (masklog_readout),
      .masklog_new_mask_i    (masklog_new_mask),
      .masklog_cause_i       (masklog_cause),
      .masklog_time_i        (masklog_time),
      .masklog_level_i       (masklog_level),
      .masklog_overflow_i    (masklog_overflow),
      .masklog_uncorr_i      (masklog_uncorr),
      .masklog_pop_o         (masklog_pop),
      .hm_hot_i              (hm_hot),
      .hm_dead_i             (hm_dead),
      .hm_stuck_i            (hm_stuck),
      .hm_automask_i         (hm_automask),
      .ro_mask_i             (ro_mask),
      .rate_rd_req_o         (rate_rd_req),
      .rate_rd_addr_o        (rate_rd_addr),
      .rate_rd_ack_i         (rate_rd_ack),
      .rate_rd_data_i        (rate_rd_data),
      .wt_req_o              (wt_req),
      .wt_write_o            (wt_write),
      .wt_addr_o             (wt_addr),
      .wt_wdata_o            (wt_wdata),
      .l1_wt_ack_i           (l1_wt_ack),
      .l1_wt_err_i           (l1_wt_err),
      .l1_wt_rdata_i         (l1_wt_rdata),
      .l1_wt_status_i        (l1_wt_status),
      .l2_wt_ack_i           (l2_wt_ack),
      .l2_wt_err_i           (l2_wt_err),
      .l2_wt_rdata_i         (l2_wt_rdata),
      .l2_wt_status_i        (l2_wt_status),
      .l1_corrected_i        (l1_corrected),
      .l1_uncorrectable_i    (l1_uncorrectable),
      .l2_corrected_i        (l2_corrected),
      .l2_uncorrectable_i    (l2_uncorrectable),
      .l1_invalid_i          (l1_invalid),
      .l2_invalid_i          (l2_invalid),
      .heartbeat_o           (heartbeat[`TK_UNIT_CFG]),
      .tmr_mismatch_o        (unit_mismatch[`TK_UNIT_CFG])
  );

endmodule
