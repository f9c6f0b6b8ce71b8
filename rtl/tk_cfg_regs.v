// Register decode and read multiplexer

`include "tk_defs.vh"

module tk_cfg_regs #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,

    // Port address, decoded in the cycle that captures it
    input                      capture_i,
    input [`TK_APB_ADDR_W-1:0] paddr_i,
    input [`TK_APB_ADDR_W-1:0] addr_i,
    input [   `TK_N_UNITS-1:0] unit_rst_i,

    // Own registers
    input [31:0] ctrl_i,
    input [31:0] status_i,
    input [31:0] commit_time_i,
    input [31:0] cfg_crc_i,
    input [31:0] commit_count_i,
    input [31:0] cfg_ecc_i,
    input [31:0] shadow_scrub_i,
    input [31:0] nn_waddr_i,
    input [31:0] nn_wdata_lo_i,
    input [31:0] nn_wdata_hi_i,
    input [31:0] nn_rdata_lo_i,
    input [31:0] nn_rdata_hi_i,
    input [31:0] nn_wstatus_i,

    // Counters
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

    // Links
    input [               N_TOWERS-1:0] link_locked_i,
    input [               N_TOWERS-1:0] tower_known_i,
    input [N_TOWERS*`TK_FE_FLAGS_W-1:0] fe_flags_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_crc_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_sync_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_seq_errors_i,
    input [N_TOWERS*`TK_LINK_CNT_W-1:0] link_lock_losses_i,

    // Fault log
    input                                        fault_valid_i,
    input [                      `TK_UNIT_W-1:0] fault_unit_i,
    input [                     `TK_CAUSE_W-1:0] fault_cause_i,
    input [                       `TK_TAG_W-1:0] fault_time_i,
    input [                                 5:0] fault_level_i,
    input [                 `TK_SMALL_CNT_W-1:0] fault_overflow_i,
    input [                 `TK_SMALL_CNT_W-1:0] wd_reset_count_i,
    input                                        fault_uncorr_i,
    input [    `TK_N_GROUPS*`TK_UPSET_CNT_W-1:0] upset_count_i,
    input [`TK_N_ECC_STORES*`TK_SMALL_CNT_W-1:0] ecc_counts_i,

    // Mask log
    input                       masklog_valid_i,
    input [                7:0] masklog_readout_i,
    input                       masklog_new_mask_i,
    input [                2:0] masklog_cause_i,
    input [      `TK_TAG_W-1:0] masklog_time_i,
    input [                5:0] masklog_level_i,
    input [`TK_SMALL_CNT_W-1:0] masklog_overflow_i,
    input                       masklog_uncorr_i,

    // Health status
    input [2*N_TILES-1:0] hm_hot_i,
    input [2*N_TILES-1:0] hm_dead_i,
    input [2*N_TILES-1:0] hm_stuck_i,
    input [2*N_TILES-1:0] hm_automask_i,
    input [2*N_TILES-1:0] ro_mask_i,

    // Neural status
    input [`TK_SMALL_CNT_W-1:0] l1_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l1_uncorrectable_i,
    input [`TK_SMALL_CNT_W-1:0] l2_corrected_i,
    input [`TK_SMALL_CNT_W-1:0] l2_uncorrectable_i,
    input [        N_CORES-1:0] l1_invalid_i,
    input [          N_OUT-1:0] l2_invalid_i,

    output [31:0] rdata_o,
    output        readable_o,
    output        writable_o,
    output        hm_status_o,
    output [ 7:0] hm_readout_o,
    output [ 4:0] hm_flags_o,
    output        shadow_o,
    output        unit_blocked_o,
    output        mismatch_o
);

  localparam N_RO = 2 * N_TILES;
  localparam AW = `TK_APB_ADDR_W;
  localparam [31:0] ENG_COUNT = N_ENG;
  localparam [31:0] TOWER_COUNT = N_TOWERS;
  localparam [31:0] READOUT_COUNT = N_RO;

  localparam [15:0] UPSET_BASE = `TK_REG_UPSET_COUNT_BASE;
  localparam RO_GROUPS = 16;

  // Decode the port address in the capture cycle
  wire [AW-1:0] next_addr = paddr_i;
  wire next_aligned = (next_addr[1:0] == 2'b00);
  wire [7:0] next_page = next_addr[15:8];
  wire next_page_control = (next_page == 8'h00);
  wire next_page_counters = (next_page == 8'h01);
  wire next_page_engines = (next_page == 8'h02);
  wire next_page_link = (next_page == 8'h04);
  wire next_page_fault = (next_page == 8'h05);
  wire next_page_masklog = (next_page == 8'h06);
  wire next_page_neural = (next_page == 8'h07);
  wire next_page_health = (next_page >= 8'h08) && (next_page <= 8'h0A);

  wire next_counter_hit = ({27'd0, next_addr[6:2]} <= 32'd16) && !next_addr[7];
  wire next_engine_hit = ({28'd0, next_addr[5:2]} < ENG_COUNT) && (next_addr[7:6] != 2'd3);
  wire next_tower_hit = ({28'd0, next_addr[7:4]} < TOWER_COUNT);
  wire next_upset_hit = (next_addr[15:6] == UPSET_BASE[15:6]) &&
      ({1'b0, next_addr[5:2]} < `TK_N_GROUPS);
  wire [9:0] next_health_word = next_addr[11:2] - 10'h200;
  wire next_readout_hit = ({22'd0, next_health_word} < READOUT_COUNT);
  wire next_in_shadow = (next_addr >= `TK_CFG_BASE) &&
      (next_addr < `TK_CFG_BASE + 4 * `TK_CFG_WORDS);

  reg next_readable;
  reg next_writable;

  always @(*) begin
    next_readable = 1'b0;
    next_writable = 1'b0;
    if (next_aligned && next_page_control) begin
      next_readable = 1'b1;
      case (next_addr)
        `TK_REG_ID, `TK_REG_VERSION, `TK_REG_STATUS, `TK_REG_COMMIT_TIME, `TK_REG_CFG_CRC,
        `TK_REG_COMMIT_COUNT, `TK_REG_CFG_ECC, `TK_REG_SHADOW_SCRUB:
        ;
        `TK_REG_CTRL: next_writable = 1'b1;
        `TK_REG_CNT_SNAP: next_writable = 1'b1;
        default: next_readable = 1'b0;
      endcase
    end else if (next_aligned && next_page_counters) begin
      next_readable = next_counter_hit;
    end else if (next_aligned && next_page_engines) begin
      next_readable = next_engine_hit;
    end else if (next_aligned && next_page_link) begin
      next_readable = next_tower_hit;
    end else if (next_aligned && next_page_fault) begin
      next_readable = 1'b1;
      case (next_addr)
        `TK_REG_FAULT_STATUS, `TK_REG_FAULT_HEAD, `TK_REG_FAULT_TIME_LO, `TK_REG_FAULT_TIME_HI,
        `TK_REG_WD_RESETS, `TK_REG_QUEUE_ECC_COUNT, `TK_REG_RATE_ECC_COUNT,
        `TK_REG_FLIGHT_ECC_COUNT, `TK_REG_FAULT_ECC_COUNT, `TK_REG_MASKLOG_ECC_COUNT:
        ;
        `TK_REG_FAULT_POP: next_writable = 1'b1;
        default: next_readable = next_upset_hit;
      endcase
    end else if (next_aligned && next_page_masklog) begin
      next_readable = 1'b1;
      case (next_addr)
        `TK_REG_MASKLOG_STATUS, `TK_REG_MASKLOG_HEAD, `TK_REG_MASKLOG_TIME_LO,
        `TK_REG_MASKLOG_TIME_HI:
        ;
        `TK_REG_MASKLOG_POP: next_writable = 1'b1;
        default: next_readable = 1'b0;
      endcase
    end else if (next_aligned && next_page_neural) begin
      next_readable = 1'b1;
      case (next_addr)
        `TK_REG_NN_WADDR, `TK_REG_NN_WDATA_LO, `TK_REG_NN_WDATA_HI: next_writable = 1'b1;
        `TK_REG_NN_WCMD: next_writable = 1'b1;
        `TK_REG_NN_RDATA_LO, `TK_REG_NN_RDATA_HI, `TK_REG_NN_WSTATUS, `TK_REG_NN_ECC_COUNT,
        `TK_REG_NN_INVALID:
        ;
        default: next_readable = 1'b0;
      endcase
    end
  end

  // Select the readout of a health status read in two one-hot halves
  wire [7:0] next_readout = next_health_word[7:0];
  wire [RO_GROUPS-1:0] next_readout_high = {{(RO_GROUPS - 1) {1'b0}}, 1'b1} << next_readout[7:4];
  wire [RO_GROUPS-1:0] next_readout_low = {{(RO_GROUPS - 1) {1'b0}}, 1'b1} << next_readout[3:0];

  // Hold the decode with the captured address, triplicated as the address is.
  // Decoding ahead takes the page and readout decode off the read data path.
  localparam PAGES = 7;
  localparam DECODE_W = 8 + PAGES + 2 * RO_GROUPS;

  wire readable_q;
  wire writable_q;
  wire hm_status_q;
  wire shadow_q;
  wire block_link_q;
  wire block_health_q;
  wire block_neural_q;
  wire block_count_q;
  wire [PAGES-1:0] page_q;
  wire [RO_GROUPS-1:0] readout_high_q;
  wire [RO_GROUPS-1:0] readout_low_q;

  tk_tmr_reg #(
      .WIDTH(DECODE_W)
  ) u_decode (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(capture_i),
      .d_i({
        next_readable,
        next_writable,
        next_aligned & next_page_health & next_readout_hit,
        next_in_shadow,
        next_page_link,
        next_page_masklog | next_page_health,
        next_page_neural,
        next_page_counters | next_page_engines,
        {
          next_page_neural,
          next_page_masklog,
          next_page_fault,
          next_page_link,
          next_page_engines,
          next_page_counters,
          next_page_control
        } & {PAGES{next_aligned}},
        next_readout_high,
        next_readout_low
      }),
      .q_o({
        readable_q,
        writable_q,
        hm_status_q,
        shadow_q,
        block_link_q,
        block_health_q,
        block_neural_q,
        block_count_q,
        page_q,
        readout_high_q,
        readout_low_q
      }),
      .mismatch_o(mismatch_o)
  );

  localparam PAGE_CONTROL = 0;
  localparam PAGE_COUNTERS = 1;
  localparam PAGE_ENGINES = 2;
  localparam PAGE_LINK = 3;
  localparam PAGE_FAULT = 4;
  localparam PAGE_MASKLOG = 5;
  localparam PAGE_NEURAL = 6;

  wire [AW-1:0] addr = addr_i;

  // Select an upset count by group
  localparam MAP_GROUPS = 16;

  wire [MAP_GROUPS*`TK_UPSET_CNT_W-1:0] upset_all = {
    {((MAP_GROUPS - `TK_N_GROUPS) * `TK_UPSET_CNT_W) {1'b0}}, upset_count_i
  };
  wire [`TK_UPSET_CNT_W-1:0] upset_data = upset_all[addr[5:2]*`TK_UPSET_CNT_W+:`TK_UPSET_CNT_W];

  // Widen the per-engine, per-tower and per-readout inputs to the full map
  localparam MAP_ENG = 16;
  localparam MAP_TOWERS = 16;
  localparam MAP_RO = 256;

  wire [        MAP_ENG*`TK_CNT_W-1:0] fired_all;
  wire [        MAP_ENG*`TK_CNT_W-1:0] passed_all;
  wire [   MAP_ENG*`TK_PRESCALE_W-1:0] presc_all;
  wire [               MAP_TOWERS-1:0] locked_all;
  wire [               MAP_TOWERS-1:0] known_all;
  wire [MAP_TOWERS*`TK_FE_FLAGS_W-1:0] flags_all;
  wire [MAP_TOWERS*`TK_LINK_CNT_W-1:0] crc_all;
  wire [MAP_TOWERS*`TK_LINK_CNT_W-1:0] sync_all;
  wire [MAP_TOWERS*`TK_LINK_CNT_W-1:0] seq_all;
  wire [MAP_TOWERS*`TK_LINK_CNT_W-1:0] loss_all;
  wire [                   MAP_RO-1:0] hot_all;
  wire [                   MAP_RO-1:0] dead_all;
  wire [                   MAP_RO-1:0] stuck_all;
  wire [                   MAP_RO-1:0] automask_all;
  wire [                   MAP_RO-1:0] mask_all;

  assign fired_all[N_ENG*`TK_CNT_W-1:0] = eng_fired_counts_i;
  assign passed_all[N_ENG*`TK_CNT_W-1:0] = eng_passed_counts_i;
  assign presc_all[N_ENG*`TK_PRESCALE_W-1:0] = presc_counts_i;
  assign locked_all[N_TOWERS-1:0] = link_locked_i;
  assign known_all[N_TOWERS-1:0] = tower_known_i;
  assign flags_all[N_TOWERS*`TK_FE_FLAGS_W-1:0] = fe_flags_i;
  assign crc_all[N_TOWERS*`TK_LINK_CNT_W-1:0] = link_crc_errors_i;
  assign sync_all[N_TOWERS*`TK_LINK_CNT_W-1:0] = link_sync_errors_i;
  assign seq_all[N_TOWERS*`TK_LINK_CNT_W-1:0] = link_seq_errors_i;
  assign loss_all[N_TOWERS*`TK_LINK_CNT_W-1:0] = link_lock_losses_i;
  assign hot_all[N_RO-1:0] = hm_hot_i;
  assign dead_all[N_RO-1:0] = hm_dead_i;
  assign stuck_all[N_RO-1:0] = hm_stuck_i;
  assign automask_all[N_RO-1:0] = hm_automask_i;
  assign mask_all[N_RO-1:0] = ro_mask_i;

  generate
    if (N_ENG < MAP_ENG) begin : g_engine_pad
      assign fired_all[MAP_ENG*`TK_CNT_W-1:N_ENG*`TK_CNT_W] = {((MAP_ENG - N_ENG) * `TK_CNT_W) {1'b0}};
      assign passed_all[MAP_ENG*`TK_CNT_W-1:N_ENG*`TK_CNT_W] = {((MAP_ENG - N_ENG) * `TK_CNT_W) {1'b0}};
      assign presc_all[MAP_ENG*`TK_PRESCALE_W-1:N_ENG*`TK_PRESCALE_W] =
          {((MAP_ENG - N_ENG) * `TK_PRESCALE_W) {1'b0}};
    end
    if (N_TOWERS < MAP_TOWERS) begin : g_tower_pad
      assign locked_all[MAP_TOWERS-1:N_TOWERS] = {(MAP_TOWERS - N_TOWERS) {1'b0}};
      assign known_all[MAP_TOWERS-1:N_TOWERS] = {(MAP_TOWERS - N_TOWERS) {1'b0}};
      assign flags_all[MAP_TOWERS*`TK_FE_FLAGS_W-1:N_TOWERS*`TK_FE_FLAGS_W] =
          {((MAP_TOWERS - N_TOWERS) * `TK_FE_FLAGS_W) {1'b0}};
      assign crc_all[MAP_TOWERS*`TK_LINK_CNT_W-1:N_TOWERS*`TK_LINK_CNT_W] =
          {((MAP_TOWERS - N_TOWERS) * `TK_LINK_CNT_W) {1'b0}};
      assign sync_all[MAP_TOWERS*`TK_LINK_CNT_W-1:N_TOWERS*`TK_LINK_CNT_W] =
          {((MAP_TOWERS - N_TOWERS) * `TK_LINK_CNT_W) {1'b0}};
      assign seq_all[MAP_TOWERS*`TK_LINK_CNT_W-1:N_TOWERS*`TK_LINK_CNT_W] =
          {((MAP_TOWERS - N_TOWERS) * `TK_LINK_CNT_W) {1'b0}};
      assign loss_all[MAP_TOWERS*`TK_LINK_CNT_W-1:N_TOWERS*`TK_LINK_CNT_W] =
          {((MAP_TOWERS - N_TOWERS) * `TK_LINK_CNT_W) {1'b0}};
    end
    if (N_RO < MAP_RO) begin : g_readout_pad
      assign hot_all[MAP_RO-1:N_RO] = {(MAP_RO - N_RO) {1'b0}};
      assign dead_all[MAP_RO-1:N_RO] = {(MAP_RO - N_RO) {1'b0}};
      assign stuck_all[MAP_RO-1:N_RO] = {(MAP_RO - N_RO) {1'b0}};
      assign automask_all[MAP_RO-1:N_RO] = {(MAP_RO - N_RO) {1'b0}};
      assign mask_all[MAP_RO-1:N_RO] = {(MAP_RO - N_RO) {1'b0}};
    end
  endgenerate

  // Counter words
  wire [ 4:0] counter_word = addr[6:2];
  wire [ 3:0] engine = addr[5:2];
  wire [ 1:0] engine_group = addr[7:6];
  wire [ 3:0] tower = addr[7:4];
  wire [ 1:0] link_word = addr[3:2];

  reg  [31:0] counter_data;

  always @(*) begin
    case (counter_word)
      5'd0: counter_data = event_number_i;
      5'd1: counter_data = snap_elapsed_i[31:0];
      5'd2: counter_data = {16'd0, snap_elapsed_i[47:32]};
      5'd3: counter_data = snap_live_i[31:0];
      5'd4: counter_data = {16'd0, snap_live_i[47:32]};
      5'd5: counter_data = snap_dead_i[31:0];
      5'd6: counter_data = {16'd0, snap_dead_i[47:32]};
      5'd7: counter_data = snap_time_i[31:0];
      5'd8: counter_data = {16'd0, snap_time_i[47:32]};
      5'd9: counter_data = class_counts_i[0*32+:32];
      5'd10: counter_data = class_counts_i[1*32+:32];
      5'd11: counter_data = class_counts_i[2*32+:32];
      5'd12: counter_data = class_counts_i[3*32+:32];
      5'd13: counter_data = class_counts_i[4*32+:32];
      5'd14: counter_data = spike_overflow_count_i;
      5'd15: counter_data = {pps_step_count_i, pps_early_count_i};
      5'd16: counter_data = tmr_mismatch_count_i;
      default: counter_data = 32'd0;
    endcase
  end

  // Engine words
  reg [31:0] engine_data;

  always @(*) begin
    case (engine_group)
      2'd0: engine_data = fired_all[{engine, 5'd0}+:32];
      2'd1: engine_data = passed_all[{engine, 5'd0}+:32];
      2'd2: engine_data = {16'd0, presc_all[{engine, 4'd0}+:16]};
      default: engine_data = 32'd0;
    endcase
  end

  // Link words
  reg [31:0] link_data;

  always @(*) begin
    case (link_word)
      2'd0:
      link_data = {
        24'd0, flags_all[{tower, 2'd0}+:`TK_FE_FLAGS_W], 2'd0, known_all[tower], locked_all[tower]
      };
      2'd1:
      link_data = {sync_all[{tower, 4'd0}+:`TK_LINK_CNT_W], crc_all[{tower, 4'd0}+:`TK_LINK_CNT_W]};
      2'd2: link_data = {16'd0, seq_all[{tower, 4'd0}+:`TK_LINK_CNT_W]};
      default: link_data = {16'd0, loss_all[{tower, 4'd0}+:`TK_LINK_CNT_W]};
    endcase
  end

  // Neural ECC totals over both layers
  wire [15:0] nn_corrected = l1_corrected_i + l2_corrected_i;
  wire [15:0] nn_uncorrectable = l1_uncorrectable_i + l2_uncorrectable_i;

  wire [15:0] core_invalid = {{(16 - N_CORES) {1'b0}}, l1_invalid_i};
  wire [15:0] out_invalid = {{(16 - N_OUT) {1'b0}}, l2_invalid_i};

  // Words of the single-register pages
  reg [31:0] control_data;
  reg [31:0] fault_data;
  reg [31:0] masklog_data;
  reg [31:0] neural_data;

  always @(*) begin
    case (addr)
      `TK_REG_ID: control_data = `TK_ID_VALUE;
      `TK_REG_VERSION: control_data = `TK_VERSION_VALUE;
      `TK_REG_CTRL: control_data = ctrl_i;
      `TK_REG_STATUS: control_data = status_i;
      `TK_REG_COMMIT_TIME: control_data = commit_time_i;
      `TK_REG_CFG_CRC: control_data = cfg_crc_i;
      `TK_REG_COMMIT_COUNT: control_data = commit_count_i;
      `TK_REG_CFG_ECC: control_data = cfg_ecc_i;
      `TK_REG_SHADOW_SCRUB: control_data = shadow_scrub_i;
      default: control_data = 32'd0;
    endcase
  end

  always @(*) begin
    case (addr)
      `TK_REG_FAULT_STATUS: fault_data = {fault_overflow_i, 10'd0, fault_level_i};
      `TK_REG_FAULT_HEAD:
      fault_data = fault_valid_i ? {1'b1, fault_uncorr_i, 18'd0, fault_cause_i, 4'd0, fault_unit_i} :
          32'd0;
      `TK_REG_FAULT_TIME_LO: fault_data = fault_valid_i ? fault_time_i[31:0] : 32'd0;
      `TK_REG_FAULT_TIME_HI: fault_data = fault_valid_i ? {16'd0, fault_time_i[47:32]} : 32'd0;
      `TK_REG_WD_RESETS: fault_data = {16'd0, wd_reset_count_i};
      `TK_REG_QUEUE_ECC_COUNT: fault_data = {16'd0, ecc_counts_i[0*16+:16]};
      `TK_REG_RATE_ECC_COUNT: fault_data = {16'd0, ecc_counts_i[1*16+:16]};
      `TK_REG_FLIGHT_ECC_COUNT: fault_data = {16'd0, ecc_counts_i[2*16+:16]};
      `TK_REG_FAULT_ECC_COUNT: fault_data = {16'd0, ecc_counts_i[3*16+:16]};
      `TK_REG_MASKLOG_ECC_COUNT: fault_data = {16'd0, ecc_counts_i[4*16+:16]};
      default: fault_data = {16'd0, upset_data};
    endcase
  end

  always @(*) begin
    case (addr)
      `TK_REG_MASKLOG_STATUS: masklog_data = {masklog_overflow_i, 10'd0, masklog_level_i};
      `TK_REG_MASKLOG_HEAD:
      masklog_data = masklog_valid_i ?
          {1'b1, masklog_uncorr_i, 18'd0, masklog_cause_i, masklog_new_mask_i, masklog_readout_i} :
          32'd0;
      `TK_REG_MASKLOG_TIME_LO: masklog_data = masklog_valid_i ? masklog_time_i[31:0] : 32'd0;
      `TK_REG_MASKLOG_TIME_HI:
      masklog_data = masklog_valid_i ? {16'd0, masklog_time_i[47:32]} : 32'd0;
      default: masklog_data = 32'd0;
    endcase
  end

  always @(*) begin
    case (addr)
      `TK_REG_NN_WADDR: neural_data = nn_waddr_i;
      `TK_REG_NN_WDATA_LO: neural_data = nn_wdata_lo_i;
      `TK_REG_NN_WDATA_HI: neural_data = nn_wdata_hi_i;
      `TK_REG_NN_RDATA_LO: neural_data = nn_rdata_lo_i;
      `TK_REG_NN_RDATA_HI: neural_data = nn_rdata_hi_i;
      `TK_REG_NN_WSTATUS: neural_data = nn_wstatus_i;
      `TK_REG_NN_ECC_COUNT: neural_data = {nn_uncorrectable, nn_corrected};
      `TK_REG_NN_INVALID: neural_data = {out_invalid, core_invalid};
      default: neural_data = 32'd0;
    endcase
  end

  // Select the word by the held page
  assign rdata_o = ({32{page_q[PAGE_CONTROL]}} & control_data) |
      ({32{page_q[PAGE_COUNTERS]}} & counter_data) | ({32{page_q[PAGE_ENGINES]}} & engine_data) |
      ({32{page_q[PAGE_LINK]}} & link_data) | ({32{page_q[PAGE_FAULT]}} & fault_data) |
      ({32{page_q[PAGE_MASKLOG]}} & masklog_data) | ({32{page_q[PAGE_NEURAL]}} & neural_data);
  assign readable_o = readable_q;
  assign writable_o = writable_q;

  // Health status comes from the monitor memory
  assign hm_status_o = hm_status_q;
  assign hm_readout_o = addr[9:2];

  // Pick the flags of the held readout from its two one-hot halves
  wire [MAP_RO-1:0] readout_select;

  genvar position;
  generate
    for (position = 0; position < MAP_RO; position = position + 1) begin : g_readout_select
      assign readout_select[position] = readout_high_q[position/RO_GROUPS] &
          readout_low_q[position%RO_GROUPS];
    end
  endgenerate

  assign hm_flags_o = {
    |(mask_all & readout_select),
    |(automask_all & readout_select),
    |(stuck_all & readout_select),
    |(dead_all & readout_select),
    |(hot_all & readout_select)
  };

  assign shadow_o = shadow_q;

  // Pages of units in local reset
  assign unit_blocked_o = (block_link_q & unit_rst_i[`TK_UNIT_LINK]) |
                          (block_health_q & unit_rst_i[`TK_UNIT_HEALTH]) |
                          (block_neural_q & (unit_rst_i[`TK_UNIT_L1] | unit_rst_i[`TK_UNIT_L2])) |
                          (block_count_q & unit_rst_i[`TK_UNIT_COUNT]);

  wire unused_ok = &{1'b0, unit_rst_i};

endmodule
