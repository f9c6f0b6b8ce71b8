// Active set changes only in the copy step

`include "tk_defs.vh"

module atomic_commit_harness #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input local_rst_i,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pwrite,
    input [`TK_APB_ADDR_W-1:0] s_apb_paddr,
    input [31:0] s_apb_pwdata,
    input [3:0] s_apb_pstrb,
    input [2:0] s_apb_pprot,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input flywheel_i,
    input [`TK_N_UNITS-1:0] unit_rst_i,
    input window_busy_i,
    input events_in_flight_i,
    input mask_request_i,
    input safe_request_i,
    input [`TK_CYCLE_CNT_W-1:0] snap_elapsed_i,
    input [`TK_CYCLE_CNT_W-1:0] snap_live_i,
    input [`TK_CYCLE_CNT_W-1:0] snap_dead_i,
    input [`TK_TAG_W-1:0] snap_time_i,
    input [`TK_CNT_W-1:0] event_number_i,
    input [`TK_N_CLASSES*`TK_CNT_W-1:0] class_counts_i,
    input [N_ENG*`TK_CNT_W-1:0] eng_fired_counts_i,
    input [N_ENG*`TK_CNT_W-1:0] eng_passed_counts_i,
    input [N_ENG*`TK_PRESCALE_W-1:0] presc_counts_i,
    input [`TK_CNT_W-1:0] spike_overflow_count_i,
    input [`TK_SMALL_CNT_W-1:0] pps_early_count_i,
    input [`TK_SMALL_CNT_W-1:0] pps_step_count_i,
    input [`TK_CNT_W-1:0] tmr_mismatch_count_i,
    input [N_TOWERS-1:0] link_locked_i,
    input [N_TOWERS-1:0] tower_known_i,
    input [N_TOWERS*`TK_FE_FLAGS_W-1:0] fe_flags_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_crc_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_sync_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_seq_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_lock_losses_i,
    input fault_valid_i,
    input [`TK_UNIT_W-1:0] fault_unit_i,
    input [`TK_CAUSE_W-1:0] fault_cause_i,
    input [`TK_TAG_W-1:0] fault_time_i,
    input [5:0] fault_level_i,
    input [`TK_SMALL_CNT_W-1:0] fault_overflow_i,
    input [`TK_SMALL_CNT_W-1:0] wd_reset_count_i,
    input masklog_valid_i,
    input [7:0] masklog_readout_i,
    input masklog_new_mask_i,
    input [2:0] masklog_cause_i,
    input [`TK_TAG_W-1:0] masklog_time_i,
    input [5:0] masklog_level_i,
    input [`TK_SMALL_CNT_W-1:0] masklog_overflow_i,
    input [2*N_TILES-1:0] hm_hot_i,
    input [2*N_TILES-1:0] hm_dead_i,
    input [2*N_TILES-1:0] hm_stuck_i,
    input [2*N_TILES-1:0] hm_automask_i,
    input [2*N_TILES-1:0] ro_mask_i,
    input rate_rd_ack_i,
    input [`TK_RATE_W-1:0] rate_rd_data_i,
    input l1_wt_ack_i,
    input l1_wt_err_i,
    input [`TK_ROW_DATA_W-1:0] l1_wt_rdata_i,
    input [1:0] l1_wt_status_i,
    input l2_wt_ack_i,
    input l2_wt_err_i,
    input [`TK_ROW_DATA_W-1:0] l2_wt_rdata_i,
    input [1:0] l2_wt_status_i,
    input [`TK_SMALL_CNT_W-1:0] l1_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l1_uncorrectable_i,
    input [`TK_SMALL_CNT_W-1:0] l2_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l2_uncorrectable_i,
    input [N_CORES-1:0] l1_invalid_i,
    input [N_OUT-1:0] l2_invalid_i
);

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire rst_n = !first_reg;

  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire commit_inhibit_o;
  wire flush_o;
  wire mask_apply_o;
  wire nn_hold_o;
  wire safe_mode_o;
  wire irq_enable_o;
  wire snapshot_o;
  wire ecc_fault_o;
  wire crc_fault_o;
  wire [`TK_MODE_W-1:0] cfg_mode_o;
  wire [`TK_LAT_W-1:0] cfg_latency_o;
  wire [`TK_WIN_W-1:0] cfg_window_o;
  wire [`TK_WIN_W-1:0] cfg_acd_stretch_o;
  wire [`TK_WIN_W-1:0] cfg_tkr_stretch_o;
  wire [`TK_WIN_W-1:0] cfg_cal_stretch_o;
  wire [`TK_AB_WIN_W-1:0] cfg_ab_window_o;
  wire cfg_merge_or_o;
  wire [`TK_FLAG_W-1:0] cfg_policy_o;
  wire [`TK_CAL_PERIOD_W-1:0] cfg_cal_period_o;
  wire [N_TOWERS-1:0] cfg_pattern_mask_o;
  wire [`TK_TAG_CYC_W-1:0] cfg_time_nominal_o;
  wire [23:0] cfg_time_tolerance_o;
  wire [`TK_HM_WINDOW_W-1:0] cfg_hm_window_o;
  wire [`TK_RATE_W-1:0] cfg_hm_hot_on_o;
  wire [`TK_RATE_W-1:0] cfg_hm_hot_off_o;
  wire [`TK_RATE_W-1:0] cfg_hm_dead_on_o;
  wire [`TK_RATE_W-1:0] cfg_hm_dead_off_o;
  wire [`TK_RATE_W-1:0] cfg_hm_stuck_o;
  wire cfg_automask_en_o;
  wire [`TK_WD_LIMIT_W-1:0] cfg_wd_limit_o;
  wire [`TK_WD_WINDOW_W-1:0] cfg_wd_window_o;
  wire [`TK_N_UNITS*`TK_WD_TIMEOUT_W-1:0] cfg_wd_timeout_o;
  wire [7:0] cfg_cal_low_o;
  wire [7:0] cfg_cal_high_o;
  wire [`TK_OPEN_W-1:0] cfg_opener_en_o;
  wire [N_ENG-1:0] cfg_eng_enable_o;
  wire [`TK_DEADTIME_W-1:0] cfg_deadtime_o;
  wire [N_ENG*`TK_PRESCALE_W-1:0] cfg_prescale_o;
  wire [N_ENG*`TK_COND_W-1:0] cfg_eng_require_o;
  wire [N_ENG*`TK_COND_W-1:0] cfg_eng_forbid_o;
  wire [N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_threshold_o;
  wire [N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_reset_o;
  wire [N_CORES*`TK_LEAK_W-1:0] cfg_core_leak_o;
  wire [N_CORES*`TK_REFR_W-1:0] cfg_core_refractory_o;
  wire [`TK_MEMBRANE_W-1:0] cfg_l2_threshold_o;
  wire [`TK_MEMBRANE_W-1:0] cfg_l2_reset_o;
  wire [`TK_LEAK_W-1:0] cfg_l2_leak_o;
  wire [`TK_REFR_W-1:0] cfg_l2_refractory_o;
  wire [N_TOWERS*`TK_DELAY_W-1:0] cfg_tower_delay_o;
  wire [N_TILES*`TK_DELAY_W-1:0] cfg_tile_delay_o;
  wire [N_TILES*N_TOWERS-1:0] cfg_veto_map_o;
  wire [2*N_TILES*`TK_GLITCH_W-1:0] cfg_ro_width_o;
  wire [2*N_TILES*`TK_HOLDOFF_W-1:0] cfg_ro_holdoff_o;
  wire [2*N_TILES*`TK_OVR_W-1:0] cfg_ro_override_o;
  wire fault_pop_o;
  wire masklog_pop_o;
  wire rate_rd_req_o;
  wire [7:0] rate_rd_addr_o;
  wire wt_req_o;
  wire wt_write_o;
  wire [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_o;
  wire [`TK_ROW_DATA_W-1:0] wt_wdata_o;
  wire heartbeat_o;

  tk_cfg #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_dut (
      .clk(clk),
      .rst_n(rst_n),
      .local_rst_i(local_rst_i),
      .s_apb_psel(s_apb_psel),
      .s_apb_penable(s_apb_penable),
      .s_apb_pwrite(s_apb_pwrite),
      .s_apb_paddr(s_apb_paddr),
      .s_apb_pwdata(s_apb_pwdata),
      .s_apb_pstrb(s_apb_pstrb),
      .s_apb_pprot(s_apb_pprot),
      .timebase_i(timebase_i),
      .flywheel_i(flywheel_i),
      .unit_rst_i(unit_rst_i),
      .window_busy_i(window_busy_i),
      .events_in_flight_i(events_in_flight_i),
      .mask_request_i(mask_request_i),
      .safe_request_i(safe_request_i),
      .snap_elapsed_i(snap_elapsed_i),
      .snap_live_i(snap_live_i),
      .snap_dead_i(snap_dead_i),
      .snap_time_i(snap_time_i),
      .event_number_i(event_number_i),
      .class_counts_i(class_counts_i),
      .eng_fired_counts_i(eng_fired_counts_i),
      .eng_passed_counts_i(eng_passed_counts_i),
      .presc_counts_i(presc_counts_i),
      .spike_overflow_count_i(spike_overflow_count_i),
      .pps_early_count_i(pps_early_count_i),
      .pps_step_count_i(pps_step_count_i),
      .tmr_mismatch_count_i(tmr_mismatch_count_i),
      .link_locked_i(link_locked_i),
      .tower_known_i(tower_known_i),
      .fe_flags_i(fe_flags_i),
      .link_crc_errors_i(link_crc_errors_i),
      .link_sync_errors_i(link_sync_errors_i),
      .link_seq_errors_i(link_seq_errors_i),
      .link_lock_losses_i(link_lock_losses_i),
      .fault_valid_i(fault_valid_i),
      .fault_unit_i(fault_unit_i),
      .fault_cause_i(fault_cause_i),
      .fault_time_i(fault_time_i),
      .fault_level_i(fault_level_i),
      .fault_overflow_i(fault_overflow_i),
      .wd_reset_count_i(wd_reset_count_i),
      .upset_count_i('0),
      .masklog_valid_i(masklog_valid_i),
      .masklog_readout_i(masklog_readout_i),
      .masklog_new_mask_i(masklog_new_mask_i),
      .masklog_cause_i(masklog_cause_i),
      .masklog_time_i(masklog_time_i),
      .masklog_level_i(masklog_level_i),
      .masklog_overflow_i(masklog_overflow_i),
      .hm_hot_i(hm_hot_i),
      .hm_dead_i(hm_dead_i),
      .hm_stuck_i(hm_stuck_i),
      .hm_automask_i(hm_automask_i),
      .ro_mask_i(ro_mask_i),
      .rate_rd_ack_i(rate_rd_ack_i),
      .rate_rd_data_i(rate_rd_data_i),
      .l1_wt_ack_i(l1_wt_ack_i),
      .l1_wt_err_i(l1_wt_err_i),
      .l1_wt_rdata_i(l1_wt_rdata_i),
      .l1_wt_status_i(l1_wt_status_i),
      .l2_wt_ack_i(l2_wt_ack_i),
      .l2_wt_err_i(l2_wt_err_i),
      .l2_wt_rdata_i(l2_wt_rdata_i),
      .l2_wt_status_i(l2_wt_status_i),
      .l1_corrected_i(l1_corrected_i),
      .l1_uncorrectable_i(l1_uncorrectable_i),
      .l2_corrected_i(l2_corrected_i),
      .l2_uncorrectable_i(l2_uncorrectable_i),
      .l1_invalid_i(l1_invalid_i),
      .l2_invalid_i(l2_invalid_i),
      .s_apb_prdata(s_apb_prdata),
      .s_apb_pready(s_apb_pready),
      .s_apb_pslverr(s_apb_pslverr),
      .commit_inhibit_o(commit_inhibit_o),
      .flush_o(flush_o),
      .mask_apply_o(mask_apply_o),
      .nn_hold_o(nn_hold_o),
      .safe_mode_o(safe_mode_o),
      .irq_enable_o(irq_enable_o),
      .snapshot_o(snapshot_o),
      .ecc_fault_o(ecc_fault_o),
      .crc_fault_o(crc_fault_o),
      .cfg_mode_o(cfg_mode_o),
      .cfg_latency_o(cfg_latency_o),
      .cfg_window_o(cfg_window_o),
      .cfg_acd_stretch_o(cfg_acd_stretch_o),
      .cfg_tkr_stretch_o(cfg_tkr_stretch_o),
      .cfg_cal_stretch_o(cfg_cal_stretch_o),
      .cfg_ab_window_o(cfg_ab_window_o),
      .cfg_merge_or_o(cfg_merge_or_o),
      .cfg_policy_o(cfg_policy_o),
      .cfg_cal_period_o(cfg_cal_period_o),
      .cfg_pattern_mask_o(cfg_pattern_mask_o),
      .cfg_time_nominal_o(cfg_time_nominal_o),
      .cfg_time_tolerance_o(cfg_time_tolerance_o),
      .cfg_hm_window_o(cfg_hm_window_o),
      .cfg_hm_hot_on_o(cfg_hm_hot_on_o),
      .cfg_hm_hot_off_o(cfg_hm_hot_off_o),
      .cfg_hm_dead_on_o(cfg_hm_dead_on_o),
      .cfg_hm_dead_off_o(cfg_hm_dead_off_o),
      .cfg_hm_stuck_o(cfg_hm_stuck_o),
      .cfg_automask_en_o(cfg_automask_en_o),
      .cfg_wd_limit_o(cfg_wd_limit_o),
      .cfg_wd_window_o(cfg_wd_window_o),
      .cfg_wd_timeout_o(cfg_wd_timeout_o),
      .cfg_cal_low_o(cfg_cal_low_o),
      .cfg_cal_high_o(cfg_cal_high_o),
      .cfg_opener_en_o(cfg_opener_en_o),
      .cfg_eng_enable_o(cfg_eng_enable_o),
      .cfg_deadtime_o(cfg_deadtime_o),
      .cfg_prescale_o(cfg_prescale_o),
      .cfg_eng_require_o(cfg_eng_require_o),
      .cfg_eng_forbid_o(cfg_eng_forbid_o),
      .cfg_core_threshold_o(cfg_core_threshold_o),
      .cfg_core_reset_o(cfg_core_reset_o),
      .cfg_core_leak_o(cfg_core_leak_o),
      .cfg_core_refractory_o(cfg_core_refractory_o),
      .cfg_l2_threshold_o(cfg_l2_threshold_o),
      .cfg_l2_reset_o(cfg_l2_reset_o),
      .cfg_l2_leak_o(cfg_l2_leak_o),
      .cfg_l2_refractory_o(cfg_l2_refractory_o),
      .cfg_tower_delay_o(cfg_tower_delay_o),
      .cfg_tile_delay_o(cfg_tile_delay_o),
      .cfg_veto_map_o(cfg_veto_map_o),
      .cfg_ro_width_o(cfg_ro_width_o),
      .cfg_ro_holdoff_o(cfg_ro_holdoff_o),
      .cfg_ro_override_o(cfg_ro_override_o),
      .fault_pop_o(fault_pop_o),
      .masklog_pop_o(masklog_pop_o),
      .rate_rd_req_o(rate_rd_req_o),
      .rate_rd_addr_o(rate_rd_addr_o),
      .wt_req_o(wt_req_o),
      .wt_write_o(wt_write_o),
      .wt_addr_o(wt_addr_o),
      .wt_wdata_o(wt_wdata_o),
      .heartbeat_o(heartbeat_o)
  );

  // Gather the active set
  localparam ACTIVE_W = $bits(
      cfg_mode_o
  ) + $bits(
      cfg_latency_o
  ) + $bits(
      cfg_window_o
  ) + $bits(
      cfg_acd_stretch_o
  ) + $bits(
      cfg_tkr_stretch_o
  ) + $bits(
      cfg_cal_stretch_o
  ) + $bits(
      cfg_ab_window_o
  ) + $bits(
      cfg_merge_or_o
  ) + $bits(
      cfg_policy_o
  ) + $bits(
      cfg_cal_period_o
  ) + $bits(
      cfg_pattern_mask_o
  ) + $bits(
      cfg_time_nominal_o
  ) + $bits(
      cfg_time_tolerance_o
  ) + $bits(
      cfg_hm_window_o
  ) + $bits(
      cfg_hm_hot_on_o
  ) + $bits(
      cfg_hm_hot_off_o
  ) + $bits(
      cfg_hm_dead_on_o
  ) + $bits(
      cfg_hm_dead_off_o
  ) + $bits(
      cfg_hm_stuck_o
  ) + $bits(
      cfg_automask_en_o
  ) + $bits(
      cfg_wd_limit_o
  ) + $bits(
      cfg_wd_window_o
  ) + $bits(
      cfg_wd_timeout_o
  ) + $bits(
      cfg_cal_low_o
  ) + $bits(
      cfg_cal_high_o
  ) + $bits(
      cfg_opener_en_o
  ) + $bits(
      cfg_eng_enable_o
  ) + $bits(
      cfg_deadtime_o
  ) + $bits(
      cfg_prescale_o
  ) + $bits(
      cfg_eng_require_o
  ) + $bits(
      cfg_eng_forbid_o
  ) + $bits(
      cfg_core_threshold_o
  ) + $bits(
      cfg_core_reset_o
  ) + $bits(
      cfg_core_leak_o
  ) + $bits(
      cfg_core_refractory_o
  ) + $bits(
      cfg_l2_threshold_o
  ) + $bits(
      cfg_l2_reset_o
  ) + $bits(
      cfg_l2_leak_o
  ) + $bits(
      cfg_l2_refractory_o
  ) + $bits(
      cfg_tower_delay_o
  ) + $bits(
      cfg_tile_delay_o
  ) + $bits(
      cfg_veto_map_o
  ) + $bits(
      cfg_ro_width_o
  ) + $bits(
      cfg_ro_holdoff_o
  ) + $bits(
      cfg_ro_override_o
  );

  wire [ACTIVE_W-1:0] active_set = {
    cfg_mode_o,
    cfg_latency_o,
    cfg_window_o,
    cfg_acd_stretch_o,
    cfg_tkr_stretch_o,
    cfg_cal_stretch_o,
    cfg_ab_window_o,
    cfg_merge_or_o,
    cfg_policy_o,
    cfg_cal_period_o,
    cfg_pattern_mask_o,
    cfg_time_nominal_o,
    cfg_time_tolerance_o,
    cfg_hm_window_o,
    cfg_hm_hot_on_o,
    cfg_hm_hot_off_o,
    cfg_hm_dead_on_o,
    cfg_hm_dead_off_o,
    cfg_hm_stuck_o,
    cfg_automask_en_o,
    cfg_wd_limit_o,
    cfg_wd_window_o,
    cfg_wd_timeout_o,
    cfg_cal_low_o,
    cfg_cal_high_o,
    cfg_opener_en_o,
    cfg_eng_enable_o,
    cfg_deadtime_o,
    cfg_prescale_o,
    cfg_eng_require_o,
    cfg_eng_forbid_o,
    cfg_core_threshold_o,
    cfg_core_reset_o,
    cfg_core_leak_o,
    cfg_core_refractory_o,
    cfg_l2_threshold_o,
    cfg_l2_reset_o,
    cfg_l2_leak_o,
    cfg_l2_refractory_o,
    cfg_tower_delay_o,
    cfg_tile_delay_o,
    cfg_veto_map_o,
    cfg_ro_width_o,
    cfg_ro_holdoff_o,
    cfg_ro_override_o
  };

  // Open windows only while the commit engine lets them, and put events in flight only
  // as their window closes; either side of the inhibit edge is allowed
  reg inhibit_reg;
  reg busy_reg;
  reg flight_reg;

  always @(posedge clk) begin
    inhibit_reg <= commit_inhibit_o;
    busy_reg <= window_busy_i;
    flight_reg <= events_in_flight_i;
  end

  always @(*) begin
    if (!first_reg && window_busy_i && !busy_reg) assume (!commit_inhibit_o || !inhibit_reg);
    if (!first_reg && events_in_flight_i && !flight_reg) assume (window_busy_i || busy_reg);
  end

  // Keep the active set of the previous cycle, from the first cycle after reset on
  reg [ACTIVE_W-1:0] active_reg;
  reg started_reg = 1'b0;

  always @(posedge clk) begin
    active_reg  <= active_set;
    started_reg <= !first_reg;
  end

  wire changed = active_set != active_reg;
  wire copy_allowed = inhibit_reg && !busy_reg && !flight_reg && commit_inhibit_o;

  // Change the active set only inhibited, drained and still inhibited
  always @(posedge clk) begin
    if (started_reg) a_atomic : assert (!changed || copy_allowed);
  end

  // Help the induction with the commit engine's own state. The copy step holds the
  // inhibit and sees a drained pipeline, and the active set loads only in that step.
  localparam [2:0] COPY_STATE = 3'd5;

  wire in_copy = u_dut.u_commit.state_q == COPY_STATE;

  always @(posedge clk) begin
    if (started_reg)
      a_copy_drained :
      assert (!in_copy || (!window_busy_i && !events_in_flight_i && commit_inhibit_o && inhibit_reg));
  end

  always @(posedge clk) begin
    if (started_reg) a_load_in_copy : assert (!u_dut.load || in_copy);
  end

endmodule
