// Configuration unit

`include "tk_defs.vh"

module tk_cfg #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input                       s_apb_psel,
    input                       s_apb_penable,
    input                       s_apb_pwrite,
    input  [`TK_APB_ADDR_W-1:0] s_apb_paddr,
    input  [              31:0] s_apb_pwdata,
    input  [               3:0] s_apb_pstrb,
    input  [               2:0] s_apb_pprot,
    output [              31:0] s_apb_prdata,
    output                      s_apb_pready,
    output                      s_apb_pslverr,

    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input                      flywheel_i,
    input [   `TK_N_UNITS-1:0] unit_rst_i,
    input                      window_busy_i,
    input                      events_in_flight_i,
    input                      mask_request_i,
    input                      safe_request_i,

    output commit_inhibit_o,
    output flush_o,
    output restart_o,
    output mask_apply_o,
    output nn_hold_o,
    output safe_mode_o,
    output irq_enable_o,
    output snapshot_o,
    output ecc_fault_o,
    output crc_fault_o,

    output [                  `TK_MODE_W-1:0] cfg_mode_o,
    output [                   `TK_LAT_W-1:0] cfg_latency_o,
    output [                   `TK_WIN_W-1:0] cfg_window_o,
    output [                   `TK_WIN_W-1:0] cfg_acd_stretch_o,
    output [                   `TK_WIN_W-1:0] cfg_tkr_stretch_o,
    output [                   `TK_WIN_W-1:0] cfg_cal_stretch_o,
    output [                `TK_AB_WIN_W-1:0] cfg_ab_window_o,
    output                                    cfg_merge_or_o,
    output [                  `TK_FLAG_W-1:0] cfg_policy_o,
    output [            `TK_CAL_PERIOD_W-1:0] cfg_cal_period_o,
    output [                    N_TOWERS-1:0] cfg_pattern_mask_o,
    output [               `TK_TAG_CYC_W-1:0] cfg_time_nominal_o,
    output [                            23:0] cfg_time_tolerance_o,
    output [             `TK_HM_WINDOW_W-1:0] cfg_hm_window_o,
    output [                  `TK_RATE_W-1:0] cfg_hm_hot_on_o,
    output [                  `TK_RATE_W-1:0] cfg_hm_hot_off_o,
    output [                  `TK_RATE_W-1:0] cfg_hm_dead_on_o,
    output [                  `TK_RATE_W-1:0] cfg_hm_dead_off_o,
    output [                  `TK_RATE_W-1:0] cfg_hm_stuck_o,
    output                                    cfg_automask_en_o,
    output [              `TK_WD_LIMIT_W-1:0] cfg_wd_limit_o,
    output [             `TK_WD_WINDOW_W-1:0] cfg_wd_window_o,
    output [`TK_N_UNITS*`TK_WD_TIMEOUT_W-1:0] cfg_wd_timeout_o,
    output [                             7:0] cfg_cal_low_o,
    output [                             7:0] cfg_cal_high_o,
    output [                  `TK_OPEN_W-1:0] cfg_opener_en_o,
    output [                       N_ENG-1:0] cfg_eng_enable_o,
    output [              `TK_DEADTIME_W-1:0] cfg_deadtime_o,
    output [        N_ENG*`TK_PRESCALE_W-1:0] cfg_prescale_o,
    output [            N_ENG*`TK_COND_W-1:0] cfg_eng_require_o,
    output [            N_ENG*`TK_COND_W-1:0] cfg_eng_forbid_o,
    output [      N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_threshold_o,
    output [      N_CORES*`TK_MEMBRANE_W-1:0] cfg_core_reset_o,
    output [          N_CORES*`TK_LEAK_W-1:0] cfg_core_leak_o,
    output [          N_CORES*`TK_REFR_W-1:0] cfg_core_refractory_o,
    output [              `TK_MEMBRANE_W-1:0] cfg_l2_threshold_o,
    output [              `TK_MEMBRANE_W-1:0] cfg_l2_reset_o,
    output [                  `TK_LEAK_W-1:0] cfg_l2_leak_o,
    output [                  `TK_REFR_W-1:0] cfg_l2_refractory_o,
    output [        N_TOWERS*`TK_DELAY_W-1:0] cfg_tower_delay_o,
    output [         N_TILES*`TK_DELAY_W-1:0] cfg_tile_delay_o,
    output [            N_TILES*N_TOWERS-1:0] cfg_veto_map_o,
    output [      2*N_TILES*`TK_GLITCH_W-1:0] cfg_ro_width_o,
    output [     2*N_TILES*`TK_HOLDOFF_W-1:0] cfg_ro_holdoff_o,
    output [         2*N_TILES*`TK_OVR_W-1:0] cfg_ro_override_o,

    input [        `TK_CYCLE_CNT_W-1:0] snap_elapsed_i,
    input [        `TK_CYCLE_CNT_W-1:0] snap_live_i,
    input [        `TK_CYCLE_CNT_W-1:0] snap_dead_i,
    input [              `TK_TAG_W-1:0] snap_time_i,
    input [              `TK_CNT_W-1:0] event_number_i,
    input [`TK_N_CLASSES*`TK_CNT_W-1:0] class_counts_i,
    input [        N_ENG*`TK_CNT_W-1:0] eng_fired_counts_i,
    input [        N_ENG*`TK_CNT_W-1:0] eng_passed_counts_i,
    input [   N_ENG*`TK_PRESCALE_W-1:0] presc_counts_i,
    input [              `TK_CNT_W-1:0] spike_overflow_count_i,
    input [        `TK_SMALL_CNT_W-1:0] pps_early_count_i,
    input [        `TK_SMALL_CNT_W-1:0] pps_step_count_i,
    input [              `TK_CNT_W-1:0] tmr_mismatch_count_i,

    input [               N_TOWERS-1:0] link_locked_i,
    input [               N_TOWERS-1:0] tower_known_i,
    input [N_TOWERS*`TK_FE_FLAGS_W-1:0] fe_flags_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_crc_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_sync_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_seq_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_lock_losses_i,

    input                                         fault_valid_i,
    input  [                      `TK_UNIT_W-1:0] fault_unit_i,
    input  [                     `TK_CAUSE_W-1:0] fault_cause_i,
    input  [                       `TK_TAG_W-1:0] fault_time_i,
    input  [                                 5:0] fault_level_i,
    input  [                 `TK_SMALL_CNT_W-1:0] fault_overflow_i,
    input  [                 `TK_SMALL_CNT_W-1:0] wd_reset_count_i,
    input                                         fault_uncorr_i,
    input  [    `TK_N_GROUPS*`TK_UPSET_CNT_W-1:0] upset_count_i,
    input  [`TK_N_ECC_STORES*`TK_SMALL_CNT_W-1:0] ecc_counts_i,
    output                                        fault_pop_o,

    input                        masklog_valid_i,
    input  [                7:0] masklog_readout_i,
    input                        masklog_new_mask_i,
    input  [                2:0] masklog_cause_i,
    input  [      `TK_TAG_W-1:0] masklog_time_i,
    input  [                5:0] masklog_level_i,
    input  [`TK_SMALL_CNT_W-1:0] masklog_overflow_i,
    input                        masklog_uncorr_i,
    output                       masklog_pop_o,

    input [2*N_TILES-1:0] hm_hot_i,
    input [2*N_TILES-1:0] hm_dead_i,
    input [2*N_TILES-1:0] hm_stuck_i,
    input [2*N_TILES-1:0] hm_automask_i,
    input [2*N_TILES-1:0] ro_mask_i,

    output                  rate_rd_req_o,
    output [           7:0] rate_rd_addr_o,
    input                   rate_rd_ack_i,
    input  [`TK_RATE_W-1:0] rate_rd_data_i,

    output                                     wt_req_o,
    output                                     wt_write_o,
    output [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_o,
    output [               `TK_ROW_DATA_W-1:0] wt_wdata_o,
    input                                      l1_wt_ack_i,
    input                                      l1_wt_err_i,
    input  [               `TK_ROW_DATA_W-1:0] l1_wt_rdata_i,
    input  [                              1:0] l1_wt_status_i,
    input                                      l2_wt_ack_i,
    input                                      l2_wt_err_i,
    input  [               `TK_ROW_DATA_W-1:0] l2_wt_rdata_i,
    input  [                              1:0] l2_wt_status_i,

    input [`TK_SMALL_CNT_W-1:0] l1_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l1_uncorrectable_i,
    input [`TK_SMALL_CNT_W-1:0] l2_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l2_uncorrectable_i,
    input [        N_CORES-1:0] l1_invalid_i,
    input [          N_OUT-1:0] l2_invalid_i,

    output heartbeat_o,
    output tmr_mismatch_o
);

  `include "tk_cfg_map.vh"
  `include "tk_secded_width.vh"

  localparam IW = `TK_CFG_INDEX_W;
  localparam CODE_W = 32 + tk_secded_chk_w(32);
  localparam WORDS = `TK_CFG_WORDS;
  localparam N_RO = 2 * N_TILES;

  // Shadow port owners
  wire                      apb_sh_en;
  wire                      apb_sh_we;
  wire [            IW-1:0] apb_sh_index;
  wire [              31:0] apb_sh_wdata;
  wire                      eng_sh_en;
  wire                      eng_sh_we;
  wire [            IW-1:0] eng_sh_index;
  wire [              31:0] eng_sh_wdata;
  wire                      sh_rd_valid;
  wire [              31:0] sh_rd_data;
  wire                      sh_rd_single;
  wire                      sh_rd_double;
  wire [              15:0] sh_corrected;
  wire [              15:0] sh_uncorrectable;
  wire                      sh_error_seen;
  wire [        CODE_W-1:0] sh_rd_code;
  wire                      host_rd_valid;
  wire                      host_rd_double;

  // Scrubber signals
  wire                      scrub_sh_en;
  wire                      scrub_sh_we;
  wire [            IW-1:0] scrub_sh_index;
  wire [        CODE_W-1:0] scrub_sh_code;
  wire                      scrub_result;
  wire                      scrub_double;
  wire                      scrub_fault;
  wire [              15:0] scrub_corrected;
  wire [              15:0] scrub_uncorrectable;
  wire                      scrub_legal;

  // Commit engine signals
  wire                      host_req;
  wire                      init_busy;
  wire                      shadow_hold;
  wire                      commit_busy;
  wire                      refused;
  wire [            IW-1:0] refused_index;
  wire [              31:0] commit_time;
  wire [              31:0] cfg_crc;
  wire [              15:0] host_count;
  wire [              15:0] mask_count;
  wire                      load;
  wire [            IW-1:0] load_index;
  wire [              31:0] load_data;
  wire                      load_keep;
  wire                      rb_own;
  wire [            IW-1:0] eng_rb_index;
  wire [            IW-1:0] sweep_index;
  wire [              31:0] rb_word;
  wire [      WORDS*32-1:0] words;

  // Register decode
  wire                      reg_capture;
  wire [`TK_APB_ADDR_W-1:0] reg_addr;
  wire [              31:0] reg_rdata;
  wire                      reg_readable;
  wire                      reg_writable;
  wire                      reg_hm_status;
  wire [               7:0] reg_hm_readout;
  wire [               4:0] reg_hm_flags;
  wire                      reg_shadow;
  wire                      reg_unit_blocked;
  wire [              31:0] shadow_mask;
  wire                      shadow_mapped;
  wire [              31:0] ctrl_value;
  wire [              31:0] nn_waddr;
  wire [              31:0] nn_wdata_lo;
  wire [              31:0] nn_wdata_hi;
  wire [              31:0] nn_rdata_lo;
  wire [              31:0] nn_rdata_hi;
  wire [              31:0] nn_wstatus;
  wire                      ctrl_nn_hold;
  wire                      apb_state_ok;
  wire                      commit_step_ok;

  // Triplet mismatch flags of the parts
  wire                      apb_mismatch;
  wire                      shadow_mismatch;
  wire                      scrub_mismatch;
  wire                      commit_mismatch;
  wire                      active_mismatch;
  wire                      sweep_mismatch;
  wire                      regs_mismatch;

  // APB slave
  tk_cfg_apb #(
      .N_CORES(N_CORES),
      .N_OUT  (N_OUT)
  ) u_apb (
      .clk               (clk),
      .rst_n             (rst_n),
      .local_rst_i       (local_rst_i),
      .s_apb_psel        (s_apb_psel),
      .s_apb_penable     (s_apb_penable),
      .s_apb_pwrite      (s_apb_pwrite),
      .s_apb_paddr       (s_apb_paddr),
      .s_apb_pwdata      (s_apb_pwdata),
      .s_apb_pstrb       (s_apb_pstrb),
      .s_apb_prdata      (s_apb_prdata),
      .s_apb_pready      (s_apb_pready),
      .s_apb_pslverr     (s_apb_pslverr),
      .init_busy_i       (init_busy),
      .shadow_hold_i     (shadow_hold),
      .unit_rst_i        (unit_rst_i),
      .capture_o         (reg_capture),
      .addr_o            (reg_addr),
      .reg_rdata_i       (reg_rdata),
      .reg_readable_i    (reg_readable),
      .reg_writable_i    (reg_writable),
      .reg_hm_status_i   (reg_hm_status),
      .reg_hm_flags_i    (reg_hm_flags),
      .reg_shadow_i      (reg_shadow),
      .reg_unit_blocked_i(reg_unit_blocked),
      .shadow_mapped_i   (shadow_mapped),
      .shadow_mask_i     (shadow_mask),
      .sh_en_o           (apb_sh_en),
      .sh_we_o           (apb_sh_we),
      .sh_index_o        (apb_sh_index),
      .sh_wdata_o        (apb_sh_wdata),
      .sh_rd_valid_i     (host_rd_valid),
      .sh_rd_data_i      (sh_rd_data),
      .commit_req_o      (host_req),
      .nn_hold_o         (ctrl_nn_hold),
      .irq_enable_o      (irq_enable_o),
      .snapshot_o        (snapshot_o),
      .fault_pop_o       (fault_pop_o),
      .masklog_pop_o     (masklog_pop_o),
      .rate_rd_req_o     (rate_rd_req_o),
      .rate_rd_ack_i     (rate_rd_ack_i),
      .rate_rd_data_i    (rate_rd_data_i),
      .wt_req_o          (wt_req_o),
      .wt_write_o        (wt_write_o),
      .wt_addr_o         (wt_addr_o),
      .wt_wdata_o        (wt_wdata_o),
      .l1_wt_ack_i       (l1_wt_ack_i),
      .l1_wt_err_i       (l1_wt_err_i),
      .l1_wt_rdata_i     (l1_wt_rdata_i),
      .l1_wt_status_i    (l1_wt_status_i),
      .l2_wt_ack_i       (l2_wt_ack_i),
      .l2_wt_err_i       (l2_wt_err_i),
      .l2_wt_rdata_i     (l2_wt_rdata_i),
      .l2_wt_status_i    (l2_wt_status_i),
      .ctrl_o            (ctrl_value),
      .nn_waddr_o        (nn_waddr),
      .nn_wdata_lo_o     (nn_wdata_lo),
      .nn_wdata_hi_o     (nn_wdata_hi),
      .nn_rdata_lo_o     (nn_rdata_lo),
      .nn_rdata_hi_o     (nn_rdata_hi),
      .nn_wstatus_o      (nn_wstatus),
      .state_ok_o        (apb_state_ok),
      .mismatch_o        (apb_mismatch)
  );

  // Field masks of the addressed shadow word
  wire [31:0] shadow_default_unused;

  tk_cfg_defaults #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_apb_table (
      .index_i  (reg_addr[IW+1:2]),
      .default_o(shadow_default_unused),
      .mask_o   (shadow_mask),
      .mapped_o (shadow_mapped)
  );

  // Status word
  wire [`TK_MODE_W-1:0] active_mode;
  wire [31:0] status_value = {
    7'd0,
    refused_index,
    7'd0,
    sh_error_seen,
    nn_hold_o,
    flywheel_i,
    active_mode,
    init_busy,
    safe_mode_o,
    refused,
    commit_busy
  };

  tk_cfg_regs #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_regs (
      .clk                   (clk),
      .rst_n                 (rst_n),
      .capture_i             (reg_capture),
      .paddr_i               (s_apb_paddr),
      .addr_i                (reg_addr),
      .unit_rst_i            (unit_rst_i),
      .ctrl_i                (ctrl_value),
      .status_i              (status_value),
      .commit_time_i         (commit_time),
      .cfg_crc_i             (cfg_crc),
      .commit_count_i        ({mask_count, host_count}),
      .cfg_ecc_i             ({sh_uncorrectable, sh_corrected}),
      .shadow_scrub_i        ({scrub_uncorrectable, scrub_corrected}),
      .nn_waddr_i            (nn_waddr),
      .nn_wdata_lo_i         (nn_wdata_lo),
      .nn_wdata_hi_i         (nn_wdata_hi),
      .nn_rdata_lo_i         (nn_rdata_lo),
      .nn_rdata_hi_i         (nn_rdata_hi),
      .nn_wstatus_i          (nn_wstatus),
      .snap_elapsed_i        (snap_elapsed_i),
      .snap_live_i           (snap_live_i),
      .snap_dead_i           (snap_dead_i),
      .snap_time_i           (snap_time_i),
      .event_number_i        (event_number_i),
      .class_counts_i        (class_counts_i),
      .eng_fired_counts_i    (eng_fired_counts_i),
      .eng_passed_counts_i   (eng_passed_counts_i),
      .presc_counts_i        (presc_counts_i),
      .spike_overflow_count_i(spike_overflow_count_i),
      .pps_early_count_i     (pps_early_count_i),
      .pps_step_count_i      (pps_step_count_i),
      .tmr_mismatch_count_i  (tmr_mismatch_count_i),
      .link_locked_i         (link_locked_i),
      .tower_known_i         (tower_known_i),
      .fe_flags_i            (fe_flags_i),
      .link_crc_errors_i     (link_crc_errors_i),
      .link_sync_errors_i    (link_sync_errors_i),
      .link_seq_errors_i     (link_seq_errors_i),
      .link_lock_losses_i    (link_lock_losses_i),
      .fault_valid_i         (fault_valid_i),
      .fault_unit_i          (fault_unit_i),
      .fault_cause_i         (fault_cause_i),
      .fault_time_i          (fault_time_i),
      .fault_level_i         (fault_level_i),
      .fault_overflow_i      (fault_overflow_i),
      .wd_reset_count_i      (wd_reset_count_i),
      .fault_uncorr_i        (fault_uncorr_i),
      .upset_count_i         (upset_count_i),
      .ecc_counts_i          (ecc_counts_i),
      .masklog_valid_i       (masklog_valid_i),
      .masklog_readout_i     (masklog_readout_i),
      .masklog_new_mask_i    (masklog_new_mask_i),
      .masklog_cause_i       (masklog_cause_i),
      .masklog_time_i        (masklog_time_i),
      .masklog_level_i       (masklog_level_i),
      .masklog_overflow_i    (masklog_overflow_i),
      .masklog_uncorr_i      (masklog_uncorr_i),
      .hm_hot_i              (hm_hot_i),
      .hm_dead_i             (hm_dead_i),
      .hm_stuck_i            (hm_stuck_i),
      .hm_automask_i         (hm_automask_i),
      .ro_mask_i             (ro_mask_i),
      .l1_corrected_i        (l1_corrected_i),
      .l1_uncorrectable_i    (l1_uncorrectable_i),
      .l2_corrected_i        (l2_corrected_i),
      .l2_uncorrectable_i    (l2_uncorrectable_i),
      .l1_invalid_i          (l1_invalid_i),
      .l2_invalid_i          (l2_invalid_i),
      .rdata_o               (reg_rdata),
      .readable_o            (reg_readable),
      .writable_o            (reg_writable),
      .hm_status_o           (reg_hm_status),
      .hm_readout_o          (reg_hm_readout),
      .hm_flags_o            (reg_hm_flags),
      .shadow_o              (reg_shadow),
      .unit_blocked_o        (reg_unit_blocked),
      .mismatch_o            (regs_mismatch)
  );

  assign rate_rd_addr_o = reg_hm_readout;

  // Shadow memory port: the commit engine first, then the host, and the
  // scrubber only in a cycle that both leave free
  wire port_busy = eng_sh_en | apb_sh_en;
  wire sh_en = port_busy | scrub_sh_en;
  wire sh_we = eng_sh_en ? eng_sh_we : (apb_sh_en ? apb_sh_we : scrub_sh_we);
  wire [IW-1:0] sh_index = eng_sh_en ? eng_sh_index : (apb_sh_en ? apb_sh_index : scrub_sh_index);
  wire [31:0] sh_wdata = eng_sh_en ? eng_sh_wdata : apb_sh_wdata;
  wire sh_code_we = ~port_busy & scrub_sh_we;

  tk_cfg_shadow #(
      .CODE_W(CODE_W)
  ) u_shadow (
      .clk            (clk),
      .rst_n          (rst_n),
      .en_i           (sh_en),
      .we_i           (sh_we),
      .index_i        (sh_index),
      .wdata_i        (sh_wdata),
      .code_we_i      (sh_code_we),
      .code_i         (scrub_sh_code),
      .rd_valid_o     (sh_rd_valid),
      .rd_data_o      (sh_rd_data),
      .rd_single_o    (sh_rd_single),
      .rd_double_o    (sh_rd_double),
      .rd_code_o      (sh_rd_code),
      .scrub_result_i (scrub_result),
      .scrub_double_i (scrub_double),
      .corrected_o    (sh_corrected),
      .uncorrectable_o(sh_uncorrectable),
      .error_seen_o   (sh_error_seen),
      .mismatch_o     (shadow_mismatch)
  );

  // Hide the scrubber's read results from the host and the engine
  assign host_rd_valid  = sh_rd_valid & ~scrub_result;
  assign host_rd_double = sh_rd_double & ~scrub_result;

  // Shadow scrubber
  tk_cfg_scrub #(
      .CODE_W(CODE_W)
  ) u_scrub (
      .clk            (clk),
      .rst_n          (rst_n),
      .local_rst_i    (local_rst_i),
      .init_busy_i    (init_busy),
      .port_busy_i    (port_busy),
      .host_write_i   (apb_sh_en & apb_sh_we),
      .host_index_i   (apb_sh_index),
      .sh_en_o        (scrub_sh_en),
      .sh_we_o        (scrub_sh_we),
      .sh_index_o     (scrub_sh_index),
      .sh_code_o      (scrub_sh_code),
      .rd_single_i    (sh_rd_single),
      .rd_double_i    (sh_rd_double),
      .rd_code_i      (sh_rd_code),
      .result_o       (scrub_result),
      .double_o       (scrub_double),
      .fault_o        (scrub_fault),
      .corrected_o    (scrub_corrected),
      .uncorrectable_o(scrub_uncorrectable),
      .legal_o        (scrub_legal),
      .mismatch_o     (scrub_mismatch)
  );

  assign ecc_fault_o = host_rd_double | scrub_fault;

  // Commit engine
  tk_cfg_commit #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_commit (
      .clk               (clk),
      .rst_n             (rst_n),
      .host_req_i        (host_req),
      .mask_request_i    (mask_request_i),
      .safe_request_i    (safe_request_i),
      .window_busy_i     (window_busy_i),
      .events_in_flight_i(events_in_flight_i),
      .timebase_i        (timebase_i),
      .sh_en_o           (eng_sh_en),
      .sh_we_o           (eng_sh_we),
      .sh_index_o        (eng_sh_index),
      .sh_wdata_o        (eng_sh_wdata),
      .sh_rd_valid_i     (host_rd_valid),
      .sh_rd_data_i      (sh_rd_data),
      .sh_rd_double_i    (host_rd_double),
      .load_o            (load),
      .load_index_o      (load_index),
      .load_data_o       (load_data),
      .load_keep_o       (load_keep),
      .rb_own_o          (rb_own),
      .rb_index_o        (eng_rb_index),
      .rb_word_i         (rb_word),
      .commit_inhibit_o  (commit_inhibit_o),
      .flush_o           (flush_o),
      .restart_o         (restart_o),
      .mask_apply_o      (mask_apply_o),
      .init_busy_o       (init_busy),
      .shadow_hold_o     (shadow_hold),
      .commit_busy_o     (commit_busy),
      .safe_mode_o       (safe_mode_o),
      .refused_o         (refused),
      .refused_index_o   (refused_index),
      .commit_time_o     (commit_time),
      .cfg_crc_o         (cfg_crc),
      .host_count_o      (host_count),
      .mask_count_o      (mask_count),
      .step_ok_o         (commit_step_ok),
      .mismatch_o        (commit_mismatch)
  );

  // Active set
  tk_cfg_active #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_active (
      .clk         (clk),
      .rst_n       (rst_n),
      .load_i      (load),
      .load_index_i(load_index),
      .load_data_i (load_data),
      .load_keep_i (load_keep),
      .rb_index_i  (rb_own ? eng_rb_index : sweep_index),
      .rb_word_o   (rb_word),
      .words_o     (words),
      .mismatch_o  (active_mismatch)
  );

  // Background CRC sweep
  tk_cfg_sweep u_sweep (
      .clk        (clk),
      .rst_n      (rst_n),
      .local_rst_i(local_rst_i),
      .own_i      (rb_own),
      .init_busy_i(init_busy),
      .cfg_crc_i  (cfg_crc),
      .rb_word_i  (rb_word),
      .index_o    (sweep_index),
      .crc_fault_o(crc_fault_o),
      .mismatch_o (sweep_mismatch)
  );

  // Beat while every sequencer is legal and moving or in an allowed wait
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n || local_rst_i) heartbeat_reg <= 1'b0;
    else heartbeat_reg <= scrub_legal & apb_state_ok & commit_step_ok;
  end

  assign heartbeat_o = heartbeat_reg;

  // Report any triplet that disagreed one cycle later, so the wide OR ends in a
  // flop. The flag is itself a triplet, so one upset in it cannot step
  // UPSET_COUNT, and its own disagreement is reported with the others.
  wire mismatch_self;
  wire mismatch_any = apb_mismatch | regs_mismatch | shadow_mismatch | scrub_mismatch |
      commit_mismatch | active_mismatch | sweep_mismatch | mismatch_self;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mismatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (mismatch_any),
      .q_o       (tmr_mismatch_o),
      .mismatch_o(mismatch_self)
  );

  // Global fields
  localparam integer IDX_MODE = `TK_CFG_IDX(`TK_REG_MODE);
  localparam integer IDX_LATENCY = `TK_CFG_IDX(`TK_REG_LATENCY);
  localparam integer IDX_WINDOWS = `TK_CFG_IDX(`TK_REG_WINDOWS);
  localparam integer IDX_MERGE = `TK_CFG_IDX(`TK_REG_MERGE);
  localparam integer IDX_POLICY = `TK_CFG_IDX(`TK_REG_POLICY);
  localparam integer IDX_CAL_PERIOD = `TK_CFG_IDX(`TK_REG_CAL_PERIOD);
  localparam integer IDX_PATTERN = `TK_CFG_IDX(`TK_REG_PATTERN_MASK);
  localparam integer IDX_NOMINAL = `TK_CFG_IDX(`TK_REG_TIME_NOMINAL);
  localparam integer IDX_TOLERANCE = `TK_CFG_IDX(`TK_REG_TIME_TOLERANCE);
  localparam integer IDX_HM_WINDOW = `TK_CFG_IDX(`TK_REG_HM_WINDOW);
  localparam integer IDX_HOT_ON = `TK_CFG_IDX(`TK_REG_HM_HOT_ON);
  localparam integer IDX_HOT_OFF = `TK_CFG_IDX(`TK_REG_HM_HOT_OFF);
  localparam integer IDX_DEAD_ON = `TK_CFG_IDX(`TK_REG_HM_DEAD_ON);
  localparam integer IDX_DEAD_OFF = `TK_CFG_IDX(`TK_REG_HM_DEAD_OFF);
  localparam integer IDX_STUCK = `TK_CFG_IDX(`TK_REG_HM_STUCK);
  localparam integer IDX_HM_CTRL = `TK_CFG_IDX(`TK_REG_HM_CTRL);
  localparam integer IDX_WD_CTRL = `TK_CFG_IDX(`TK_REG_WD_CTRL);

  wire [31:0] windows_word = words[32*IDX_WINDOWS+:32];
  wire [31:0] merge_word = words[32*IDX_MERGE+:32];
  wire [31:0] wd_ctrl_word = words[32*IDX_WD_CTRL+:32];

  assign active_mode = words[32*IDX_MODE+:`TK_MODE_W];
  assign cfg_mode_o = active_mode;
  assign cfg_latency_o = words[32*IDX_LATENCY+:`TK_LAT_W];
  assign cfg_window_o = windows_word[0+:`TK_WIN_W];
  assign cfg_acd_stretch_o = windows_word[8+:`TK_WIN_W];
  assign cfg_tkr_stretch_o = windows_word[16+:`TK_WIN_W];
  assign cfg_cal_stretch_o = windows_word[24+:`TK_WIN_W];
  assign cfg_ab_window_o = merge_word[0+:`TK_AB_WIN_W];
  assign cfg_merge_or_o = merge_word[8];
  assign cfg_policy_o = words[32*IDX_POLICY+:`TK_FLAG_W];
  assign cfg_cal_period_o = words[32*IDX_CAL_PERIOD+:`TK_CAL_PERIOD_W];
  assign cfg_pattern_mask_o = words[32*IDX_PATTERN+:N_TOWERS];
  assign cfg_time_nominal_o = words[32*IDX_NOMINAL+:`TK_TAG_CYC_W];
  assign cfg_time_tolerance_o = words[32*IDX_TOLERANCE+:24];
  assign cfg_hm_window_o = words[32*IDX_HM_WINDOW+:`TK_HM_WINDOW_W];
  assign cfg_hm_hot_on_o = words[32*IDX_HOT_ON+:`TK_RATE_W];
  assign cfg_hm_hot_off_o = words[32*IDX_HOT_OFF+:`TK_RATE_W];
  assign cfg_hm_dead_on_o = words[32*IDX_DEAD_ON+:`TK_RATE_W];
  assign cfg_hm_dead_off_o = words[32*IDX_DEAD_OFF+:`TK_RATE_W];
  assign cfg_hm_stuck_o = words[32*IDX_STUCK+:`TK_RATE_W];
  assign cfg_automask_en_o = words[32*IDX_HM_CTRL];
  assign cfg_wd_limit_o = wd_ctrl_word[0+:`TK_WD_LIMIT_W];
  assign cfg_wd_window_o = wd_ctrl_word[8+:`TK_WD_WINDOW_W];

  // Per-mode fields of the active mode
  reg [31:0] mode_cfg0;
  reg [31:0] mode_cfg1;

  always @(*) begin
    case (active_mode)
      `TK_MODE_SCIENCE: begin
        mode_cfg0 = words[32*(TK_CFG_MODE_FIRST+0)+:32];
        mode_cfg1 = words[32*(TK_CFG_MODE_FIRST+1)+:32];
      end
      `TK_MODE_CALIB: begin
        mode_cfg0 = words[32*(TK_CFG_MODE_FIRST+2)+:32];
        mode_cfg1 = words[32*(TK_CFG_MODE_FIRST+3)+:32];
      end
      `TK_MODE_HIGH_RATE: begin
        mode_cfg0 = words[32*(TK_CFG_MODE_FIRST+4)+:32];
        mode_cfg1 = words[32*(TK_CFG_MODE_FIRST+5)+:32];
      end
      default: begin
        mode_cfg0 = words[32*(TK_CFG_MODE_FIRST+6)+:32];
        mode_cfg1 = words[32*(TK_CFG_MODE_FIRST+7)+:32];
      end
    endcase
  end

  wire neural_run = mode_cfg0[16];

  assign cfg_cal_low_o = mode_cfg0[7:0];
  assign cfg_cal_high_o = mode_cfg0[15:8];
  assign cfg_opener_en_o = mode_cfg0[24+:`TK_OPEN_W];
  assign cfg_eng_enable_o = mode_cfg1[N_ENG-1:0];
  assign cfg_deadtime_o = mode_cfg1[16+:`TK_DEADTIME_W];
  assign nn_hold_o = ctrl_nn_hold | ~neural_run;

  // Per-engine fields
  genvar engine;
  generate
    for (engine = 0; engine < N_ENG; engine = engine + 1) begin : g_engine
      localparam integer PRESC_WORD = TK_CFG_PRESC_FIRST + engine / 2;
      localparam integer PRESC_LSB = 16 * (engine % 2);
      reg [`TK_PRESCALE_W-1:0] prescale;

      always @(*) begin
        case (active_mode)
          `TK_MODE_SCIENCE: prescale = words[32*(PRESC_WORD+0*TK_CFG_PRESC_PER_MODE)+PRESC_LSB+:16];
          `TK_MODE_CALIB: prescale = words[32*(PRESC_WORD+1*TK_CFG_PRESC_PER_MODE)+PRESC_LSB+:16];
          `TK_MODE_HIGH_RATE:
          prescale = words[32*(PRESC_WORD+2*TK_CFG_PRESC_PER_MODE)+PRESC_LSB+:16];
          default: prescale = words[32*(PRESC_WORD+3*TK_CFG_PRESC_PER_MODE)+PRESC_LSB+:16];
        endcase
      end

      assign cfg_prescale_o[`TK_PRESCALE_W*engine+:`TK_PRESCALE_W] = prescale;
      assign cfg_eng_require_o[`TK_COND_W*engine+:`TK_COND_W] =
          words[32*(TK_CFG_ENG_FIRST+2*engine)+:32];
      assign cfg_eng_forbid_o[`TK_COND_W*engine+:`TK_COND_W] =
          words[32*(TK_CFG_ENG_FIRST+2*engine+1)+:32];
    end
  endgenerate

  // Neuron parameters
  genvar core;
  generate
    for (core = 0; core < N_CORES; core = core + 1) begin : g_core
      wire [31:0] cfg0 = words[32*(TK_CFG_CORE_FIRST+2*core)+:32];
      wire [31:0] cfg1 = words[32*(TK_CFG_CORE_FIRST+2*core+1)+:32];
      assign cfg_core_threshold_o[`TK_MEMBRANE_W*core+:`TK_MEMBRANE_W] = cfg0[15:0];
      assign cfg_core_reset_o[`TK_MEMBRANE_W*core+:`TK_MEMBRANE_W] = cfg0[31:16];
      assign cfg_core_leak_o[`TK_LEAK_W*core+:`TK_LEAK_W] = cfg1[3:0];
      assign cfg_core_refractory_o[`TK_REFR_W*core+:`TK_REFR_W] = cfg1[11:8];
      wire unused_reserved = &{1'b0, cfg1};
    end
  endgenerate

  wire [31:0] l2_cfg0 = words[32*TK_CFG_L2_FIRST+:32];
  wire [31:0] l2_cfg1 = words[32*(TK_CFG_L2_FIRST+1)+:32];

  assign cfg_l2_threshold_o = l2_cfg0[15:0];
  assign cfg_l2_reset_o = l2_cfg0[31:16];
  assign cfg_l2_leak_o = l2_cfg1[3:0];
  assign cfg_l2_refractory_o = l2_cfg1[11:8];

  wire unused_l2 = &{1'b0, l2_cfg1};

  // Towers and watchdog timeouts
  genvar tower;
  generate
    for (tower = 0; tower < N_TOWERS; tower = tower + 1) begin : g_tower
      assign cfg_tower_delay_o[`TK_DELAY_W*tower+:`TK_DELAY_W] =
          words[32*(TK_CFG_TOWER_FIRST+tower)+:`TK_DELAY_W];
    end
  endgenerate

  genvar unit;
  generate
    for (unit = 0; unit < `TK_N_UNITS; unit = unit + 1) begin : g_unit
      assign cfg_wd_timeout_o[`TK_WD_TIMEOUT_W*unit+:`TK_WD_TIMEOUT_W] =
          words[32*(TK_CFG_WD_FIRST+unit)+:`TK_WD_TIMEOUT_W];
    end
  endgenerate

  // Tiles and their readouts
  genvar tile;
  generate
    for (tile = 0; tile < N_TILES; tile = tile + 1) begin : g_tile
      wire [31:0] readouts = words[32*(TK_CFG_TILE_FIRST+2*tile)+:32];
      wire [31:0] tile_map = words[32*(TK_CFG_TILE_FIRST+2*tile+1)+:32];
      assign cfg_ro_width_o[`TK_GLITCH_W*(2*tile)+:`TK_GLITCH_W] = readouts[3:0];
      assign cfg_ro_holdoff_o[`TK_HOLDOFF_W*(2*tile)+:`TK_HOLDOFF_W] = readouts[9:4];
      assign cfg_ro_override_o[`TK_OVR_W*(2*tile)+:`TK_OVR_W] = readouts[13:12];
      assign cfg_ro_width_o[`TK_GLITCH_W*(2*tile+1)+:`TK_GLITCH_W] = readouts[19:16];
      assign cfg_ro_holdoff_o[`TK_HOLDOFF_W*(2*tile+1)+:`TK_HOLDOFF_W] = readouts[25:20];
      assign cfg_ro_override_o[`TK_OVR_W*(2*tile+1)+:`TK_OVR_W] = readouts[29:28];
      assign cfg_tile_delay_o[`TK_DELAY_W*tile+:`TK_DELAY_W] = tile_map[5:0];
      assign cfg_veto_map_o[N_TOWERS*tile+:N_TOWERS] = tile_map[16+:N_TOWERS];
      wire unused_reserved = &{1'b0, readouts, tile_map};
    end
  endgenerate

  // Inputs and reserved bits read by nothing in this unit
  wire unused_ok = &{
    1'b0,
    s_apb_pprot,
    sh_rd_single,
    shadow_default_unused,
    N_RO[0],
    windows_word,
    merge_word,
    wd_ctrl_word,
    mode_cfg0,
    mode_cfg1
  };

endmodule
