// Register decode and read multiplexer

`include "tk_defs.vh"

module tk_cfg_regs #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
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
    input                       fault_valid_i,
    input [     `TK_UNIT_W-1:0] fault_unit_i,
    input [    `TK_CAUSE_W-1:0] fault_cause_i,
    input [      `TK_TAG_W-1:0] fault_time_i,
    input [                5:0] fault_level_i,
    input [`TK_SMALL_CNT_W-1:0] fault_overflow_i,
    input [`TK_SMALL_CNT_W-1:0] wd_reset_count_i,
    input [`TK_N_GROUPS*`TK_UPSET_CNT_W-1:0] upset_count_i,

    // Mask log
    input                       masklog_valid_i,
    input [                7:0] masklog_readout_i,
    input                       masklog_new_mask_i,
    input [                2:0] masklog_cause_i,
    input [      `TK_TAG_W-1:0] masklog_time_i,
    input [                5:0] masklog_level_i,
    input [`TK_SMALL_CNT_W-1:0] masklog_overflow_i,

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

    output reg [31:0] rdata_o,
    output reg        readable_o,
    output reg        writable_o,
    output            hm_status_o,
    output     [ 7:0] hm_readout_o,
    output     [ 4:0] hm_flags_o,
    output            shadow_o,
    output            unit_blocked_o
);

  localparam N_RO = 2 * N_TILES;
  localparam AW = `TK_APB_ADDR_W;
  localparam [31:0] ENG_COUNT = N_ENG;
  localparam [31:0] TOWER_COUNT = N_TOWERS;
  localparam [31:0] READOUT_COUNT = N_RO;

  wire [AW-1:0] addr = addr_i;
  wire aligned = (addr[1:0] == 2'b00);

  // Page decode
  wire page_control = (addr[15:8] == 8'h00);
  wire page_counters = (addr[15:8] == 8'h01);
  wire page_engines = (addr[15:8] == 8'h02);
  wire page_link = (addr[15:8] == 8'h04);
  wire page_fault = (addr[15:8] == 8'h05);
  wire page_masklog = (addr[15:8] == 8'h06);
  wire page_neural = (addr[15:8] == 8'h07);
  wire page_health = (addr[15:8] >= 8'h08) && (addr[15:8] <= 8'h0A);
  // Select an upset count by group
  localparam MAP_GROUPS = 16;
  localparam [15:0] UPSET_BASE = `TK_REG_UPSET_COUNT_BASE;

  wire [MAP_GROUPS*`TK_UPSET_CNT_W-1:0] upset_all = {
    {((MAP_GROUPS - `TK_N_GROUPS) * `TK_UPSET_CNT_W) {1'b0}}, upset_count_i
  };
  wire upset_hit = (addr[15:6] == UPSET_BASE[15:6]) && ({1'b0, addr[5:2]} < `TK_N_GROUPS);
  wire [`TK_UPSET_CNT_W-1:0] upset_data = upset_all[addr[5:2]*`TK_UPSET_CNT_W+:`TK_UPSET_CNT_W];

  wire in_shadow = (addr >= `TK_CFG_BASE) && (addr < `TK_CFG_BASE + 4 * `TK_CFG_WORDS);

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
  wire [4:0] counter_word = addr[6:2];
  wire [3:0] engine = addr[5:2];
  wire [1:0] engine_group = addr[7:6];
  wire engine_exists = ({28'd0, engine} < ENG_COUNT);
  wire [3:0] tower = addr[7:4];
  wire tower_exists = ({28'd0, tower} < TOWER_COUNT);
  wire [1:0] link_word = addr[3:2];
  wire [9:0] health_word = addr[11:2] - 10'h200;
  wire readout_exists = ({22'd0, health_word} < READOUT_COUNT);

  reg [31:0] counter_data;
  reg counter_hit;

  always @(*) begin
    counter_hit  = 1'b1;
    counter_data = 32'd0;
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
      default: counter_hit = 1'b0;
    endcase
    if (addr[7]) counter_hit = 1'b0;
  end

  // Engine words
  reg [31:0] engine_data;
  reg engine_hit;

  always @(*) begin
    engine_hit  = engine_exists;
    engine_data = 32'd0;
    if (engine_exists) begin
      case (engine_group)
        2'd0: engine_data = fired_all[{engine, 5'd0}+:32];
        2'd1: engine_data = passed_all[{engine, 5'd0}+:32];
        2'd2: engine_data = {16'd0, presc_all[{engine, 4'd0}+:16]};
        default: engine_hit = 1'b0;
      endcase
    end
  end

  // Link words
  reg [31:0] link_data;

  always @(*) begin
    link_data = 32'd0;
    if (tower_exists) begin
      case (link_word)
        2'd0:
        link_data = {
          24'd0, flags_all[{tower, 2'd0}+:`TK_FE_FLAGS_W], 2'd0, known_all[tower], locked_all[tower]
        };
        2'd1:
        link_data = {
          sync_all[{tower, 4'd0}+:`TK_LINK_CNT_W], crc_all[{tower, 4'd0}+:`TK_LINK_CNT_W]
        };
        2'd2: link_data = {16'd0, seq_all[{tower, 4'd0}+:`TK_LINK_CNT_W]};
        default: link_data = {16'd0, loss_all[{tower, 4'd0}+:`TK_LINK_CNT_W]};
      endcase
    end
  end

  // Neural ECC totals over both layers
  wire [15:0] nn_corrected = l1_corrected_i + l2_corrected_i;
  wire [15:0] nn_uncorrectable = l1_uncorrectable_i + l2_uncorrectable_i;
  wire [15:0] core_invalid = {{(16 - N_CORES) {1'b0}}, l1_invalid_i};
  wire [15:0] out_invalid = {{(16 - N_OUT) {1'b0}}, l2_invalid_i};

  // Select the word
  always @(*) begin
    rdata_o = 32'd0;
    readable_o = 1'b0;
    writable_o = 1'b0;
    if (aligned && page_control) begin
      readable_o = 1'b1;
      case (addr)
        `TK_REG_ID: rdata_o = `TK_ID_VALUE;
        `TK_REG_VERSION: rdata_o = `TK_VERSION_VALUE;
        `TK_REG_CTRL: begin
          rdata_o = ctrl_i;
          writable_o = 1'b1;
        end
        `TK_REG_STATUS: rdata_o = status_i;
        `TK_REG_COMMIT_TIME: rdata_o = commit_time_i;
        `TK_REG_CFG_CRC: rdata_o = cfg_crc_i;
        `TK_REG_COMMIT_COUNT: rdata_o = commit_count_i;
        `TK_REG_CFG_ECC: rdata_o = cfg_ecc_i;
        `TK_REG_CNT_SNAP: writable_o = 1'b1;
        `TK_REG_SHADOW_SCRUB: rdata_o = shadow_scrub_i;
        default: readable_o = 1'b0;
      endcase
    end else if (aligned && page_counters) begin
      readable_o = counter_hit;
      rdata_o = counter_data;
    end else if (aligned && page_engines) begin
      readable_o = engine_hit;
      rdata_o = engine_data;
    end else if (aligned && page_link) begin
      readable_o = tower_exists;
      rdata_o = link_data;
    end else if (aligned && page_fault) begin
      readable_o = 1'b1;
      case (addr)
        `TK_REG_FAULT_STATUS: rdata_o = {fault_overflow_i, 10'd0, fault_level_i};
        `TK_REG_FAULT_HEAD:
        rdata_o = fault_valid_i ? {1'b1, 19'd0, fault_cause_i, 4'd0, fault_unit_i} : 32'd0;
        `TK_REG_FAULT_TIME_LO: rdata_o = fault_valid_i ? fault_time_i[31:0] : 32'd0;
        `TK_REG_FAULT_TIME_HI: rdata_o = fault_valid_i ? {16'd0, fault_time_i[47:32]} : 32'd0;
        `TK_REG_FAULT_POP: writable_o = 1'b1;
        `TK_REG_WD_RESETS: rdata_o = {16'd0, wd_reset_count_i};
        default: begin
          readable_o = upset_hit;
          rdata_o = {16'd0, upset_data};
        end
      endcase
    end else if (aligned && page_masklog) begin
      readable_o = 1'b1;
      case (addr)
        `TK_REG_MASKLOG_STATUS: rdata_o = {masklog_overflow_i, 10'd0, masklog_level_i};
        `TK_REG_MASKLOG_HEAD:
        rdata_o = masklog_valid_i ?
            {1'b1, 19'd0, masklog_cause_i, masklog_new_mask_i, masklog_readout_i} : 32'd0;
        `TK_REG_MASKLOG_TIME_LO: rdata_o = masklog_valid_i ? masklog_time_i[31:0] : 32'd0;
        `TK_REG_MASKLOG_TIME_HI: rdata_o = masklog_valid_i ? {16'd0, masklog_time_i[47:32]} : 32'd0;
        `TK_REG_MASKLOG_POP: writable_o = 1'b1;
        default: readable_o = 1'b0;
      endcase
    end else if (aligned && page_neural) begin
      readable_o = 1'b1;
      case (addr)
        `TK_REG_NN_WADDR: begin
          rdata_o = nn_waddr_i;
          writable_o = 1'b1;
        end
        `TK_REG_NN_WDATA_LO: begin
          rdata_o = nn_wdata_lo_i;
          writable_o = 1'b1;
        end
        `TK_REG_NN_WDATA_HI: begin
          rdata_o = nn_wdata_hi_i;
          writable_o = 1'b1;
        end
        `TK_REG_NN_WCMD: writable_o = 1'b1;
        `TK_REG_NN_RDATA_LO: rdata_o = nn_rdata_lo_i;
        `TK_REG_NN_RDATA_HI: rdata_o = nn_rdata_hi_i;
        `TK_REG_NN_WSTATUS: rdata_o = nn_wstatus_i;
        `TK_REG_NN_ECC_COUNT: rdata_o = {nn_uncorrectable, nn_corrected};
        `TK_REG_NN_INVALID: rdata_o = {out_invalid, core_invalid};
        default: readable_o = 1'b0;
      endcase
    end
  end

  // Health status comes from the monitor memory
  wire [7:0] readout = health_word[7:0];

  assign hm_status_o = aligned & page_health & readout_exists;
  assign hm_readout_o = readout;

  assign hm_flags_o = readout_exists ? {
    mask_all[readout], automask_all[readout], stuck_all[readout], dead_all[readout], hot_all[readout]
  } : 5'd0;

  assign shadow_o = in_shadow;

  // Pages of units in local reset
  assign unit_blocked_o = (page_link & unit_rst_i[`TK_UNIT_LINK]) |
                          ((page_masklog | page_health) & unit_rst_i[`TK_UNIT_HEALTH]) |
                          (page_neural & (unit_rst_i[`TK_UNIT_L1] | unit_rst_i[`TK_UNIT_L2])) |
                          ((page_counters | page_engines) & unit_rst_i[`TK_UNIT_COUNT]);

  wire unused_ok = &{1'b0, unit_rst_i};

endmodule
