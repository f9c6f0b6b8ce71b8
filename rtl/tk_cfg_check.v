// Commit range checks

`include "tk_defs.vh"

module tk_cfg_check #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,

    input                       valid_i,
    input [`TK_CFG_INDEX_W-1:0] index_i,
    input [               31:0] data_i,
    input                       double_i,

    output                       result_bad_o,
    output [`TK_CFG_INDEX_W-1:0] result_index_o,
    output                       mismatch_o
);

  `include "tk_cfg_map.vh"

  localparam IW = `TK_CFG_INDEX_W;
  localparam integer IDX_LATENCY_AT = `TK_CFG_IDX(`TK_REG_LATENCY);
  localparam [IW-1:0] IDX_LATENCY = IDX_LATENCY_AT[IW-1:0];
  localparam integer IDX_WINDOWS_AT = `TK_CFG_IDX(`TK_REG_WINDOWS);
  localparam [IW-1:0] IDX_WINDOWS = IDX_WINDOWS_AT[IW-1:0];
  localparam integer IDX_MERGE_AT = `TK_CFG_IDX(`TK_REG_MERGE);
  localparam [IW-1:0] IDX_MERGE = IDX_MERGE_AT[IW-1:0];
  localparam integer IDX_NOMINAL_AT = `TK_CFG_IDX(`TK_REG_TIME_NOMINAL);
  localparam [IW-1:0] IDX_NOMINAL = IDX_NOMINAL_AT[IW-1:0];
  localparam integer IDX_TOLERANCE_AT = `TK_CFG_IDX(`TK_REG_TIME_TOLERANCE);
  localparam [IW-1:0] IDX_TOLERANCE = IDX_TOLERANCE_AT[IW-1:0];
  localparam integer IDX_HM_WINDOW_AT = `TK_CFG_IDX(`TK_REG_HM_WINDOW);
  localparam [IW-1:0] IDX_HM_WINDOW = IDX_HM_WINDOW_AT[IW-1:0];
  localparam integer IDX_HOT_ON_AT = `TK_CFG_IDX(`TK_REG_HM_HOT_ON);
  localparam [IW-1:0] IDX_HOT_ON = IDX_HOT_ON_AT[IW-1:0];
  localparam integer IDX_HOT_OFF_AT = `TK_CFG_IDX(`TK_REG_HM_HOT_OFF);
  localparam [IW-1:0] IDX_HOT_OFF = IDX_HOT_OFF_AT[IW-1:0];
  localparam integer IDX_DEAD_ON_AT = `TK_CFG_IDX(`TK_REG_HM_DEAD_ON);
  localparam [IW-1:0] IDX_DEAD_ON = IDX_DEAD_ON_AT[IW-1:0];
  localparam integer IDX_DEAD_OFF_AT = `TK_CFG_IDX(`TK_REG_HM_DEAD_OFF);
  localparam [IW-1:0] IDX_DEAD_OFF = IDX_DEAD_OFF_AT[IW-1:0];
  localparam integer TOWER_END_AT = TK_CFG_TOWER_FIRST + N_TOWERS;
  localparam integer WD_END_AT = TK_CFG_WD_FIRST + `TK_N_UNITS;
  localparam integer TILE_END_AT = TK_CFG_TILE_FIRST + 2 * N_TILES;
  localparam [IW-1:0] TOWER_FIRST = TK_CFG_TOWER_FIRST[IW-1:0];
  localparam [IW-1:0] TOWER_END = TOWER_END_AT[IW-1:0];
  localparam [IW-1:0] WD_FIRST = TK_CFG_WD_FIRST[IW-1:0];
  localparam [IW-1:0] WD_END = WD_END_AT[IW-1:0];
  localparam [IW-1:0] TILE_FIRST = TK_CFG_TILE_FIRST[IW-1:0];
  localparam [IW:0] TILE_END = TILE_END_AT[IW:0];

  localparam [`TK_WIN_W-1:0] WIN_MAX = `TK_WIN_MAX;
  localparam [`TK_DELAY_W-1:0] DELAY_MAX = `TK_DELAY_MAX;
  localparam [`TK_LAT_W-1:0] LAT_MIN = `TK_LAT_MIN;
  localparam [`TK_HM_WINDOW_W-1:0] HM_WINDOW_MIN = `TK_HM_WINDOW_MIN;
  localparam [`TK_TAG_CYC_W-1:0] NOMINAL_MIN = 27'd1024;
  localparam [`TK_WD_TIMEOUT_W-1:0] TIMEOUT_MIN = 16'd64;

  // Hold the earlier words that later checks compare against, triplicated,
  // because an upset in them would refuse a good word or pass a bad one
  wire [`TK_TAG_CYC_W-1:0] nominal_reg;
  wire [   `TK_RATE_W-1:0] hot_on_reg;
  wire [   `TK_RATE_W-1:0] dead_on_reg;
  wire                     mismatch_nominal;
  wire                     mismatch_hot_on;
  wire                     mismatch_dead_on;

  tk_tmr_reg #(
      .WIDTH(`TK_TAG_CYC_W)
  ) u_nominal (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (valid_i && index_i == IDX_NOMINAL),
      .d_i       (data_i[`TK_TAG_CYC_W-1:0]),
      .q_o       (nominal_reg),
      .mismatch_o(mismatch_nominal)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_RATE_W)
  ) u_hot_on (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (valid_i && index_i == IDX_HOT_ON),
      .d_i       (data_i[`TK_RATE_W-1:0]),
      .q_o       (hot_on_reg),
      .mismatch_o(mismatch_hot_on)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_RATE_W)
  ) u_dead_on (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (valid_i && index_i == IDX_DEAD_ON),
      .d_i       (data_i[`TK_RATE_W-1:0]),
      .q_o       (dead_on_reg),
      .mismatch_o(mismatch_dead_on)
  );

  // Field checks
  function automatic window_ok;
    input [`TK_WIN_W-1:0] value;
    begin
      window_ok = (value != 0) && (value <= WIN_MAX);
    end
  endfunction

  // Every checked field lies inside its word's mask, so the raw word is checked
  wire [`TK_DELAY_W-1:0] delay = data_i[`TK_DELAY_W-1:0];
  wire [`TK_RATE_W-1:0] rate = data_i[`TK_RATE_W-1:0];
  wire [23:0] tolerance = data_i[23:0];
  wire [`TK_TAG_CYC_W-1:0] tolerance_x4 = {1'b0, tolerance, 2'b00};
  wire [`TK_TAG_CYC_W:0] tolerance_end = {1'b0, nominal_reg} + {4'd0, tolerance};

  wire latency_ok = (data_i[`TK_LAT_W-1:0] >= LAT_MIN);
  wire windows_ok = window_ok(
      data_i[5:0]
  ) && window_ok(
      data_i[13:8]
  ) && window_ok(
      data_i[21:16]
  ) && window_ok(
      data_i[29:24]
  );
  wire merge_ok = (data_i[`TK_AB_WIN_W-1:0] != 0);
  wire nominal_ok = (data_i[`TK_TAG_CYC_W-1:0] >= NOMINAL_MIN);
  wire tolerance_ok = (tolerance_x4 < nominal_reg) && !tolerance_end[`TK_TAG_CYC_W];
  wire hm_window_ok = (data_i[`TK_HM_WINDOW_W-1:0] >= HM_WINDOW_MIN);
  wire hot_off_ok = (rate <= hot_on_reg);
  wire dead_off_ok = (rate >= dead_on_reg);
  wire delay_ok = (delay <= DELAY_MAX);
  wire timeout_ok = (data_i[`TK_WD_TIMEOUT_W-1:0] >= TIMEOUT_MIN);
  wire tile_ok = (data_i[3:0] != 0) && (data_i[19:16] != 0) &&
                 (data_i[13:12] != 2'b11) && (data_i[29:28] != 2'b11);

  // Word classes
  wire in_tower = (index_i >= TOWER_FIRST) && (index_i < TOWER_END);
  wire in_wd = (index_i >= WD_FIRST) && (index_i < WD_END);
  wire in_tile = (index_i >= TILE_FIRST) && ({1'b0, index_i} < TILE_END);
  wire tile_map = index_i[0];

  localparam CLASSES = 12;

  wire [CLASSES-1:0] class_hit = {
    index_i == IDX_LATENCY,
    index_i == IDX_WINDOWS,
    index_i == IDX_MERGE,
    index_i == IDX_NOMINAL,
    index_i == IDX_TOLERANCE,
    index_i == IDX_HM_WINDOW,
    index_i == IDX_HOT_OFF,
    index_i == IDX_DEAD_OFF,
    in_tower,
    in_wd,
    in_tile & ~tile_map,
    in_tile & tile_map
  };

  wire [CLASSES-1:0] field_ok = {
    latency_ok,
    windows_ok,
    merge_ok,
    nominal_ok,
    tolerance_ok,
    hm_window_ok,
    hot_off_ok,
    dead_off_ok,
    delay_ok,
    timeout_ok,
    tile_ok,
    delay_ok
  };

  // Register the compares, then judge the word from its class. The stage is
  // triplicated, because one upset in it would refuse a good commit or let an
  // out-of-range word into the active set.
  localparam RESULT_W = 1 + IW + CLASSES;

  wire valid_reg;
  wire double_reg;
  wire [IW-1:0] index_reg;
  wire [CLASSES-1:0] failed_reg;
  wire mismatch_valid;
  wire mismatch_result;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (valid_i),
      .q_o       (valid_reg),
      .mismatch_o(mismatch_valid)
  );

  tk_tmr_reg #(
      .WIDTH(RESULT_W)
  ) u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (valid_i),
      .d_i       ({double_i, index_i, class_hit & ~field_ok}),
      .q_o       ({double_reg, index_reg, failed_reg}),
      .mismatch_o(mismatch_result)
  );

  assign result_bad_o = valid_reg & (double_reg | (|failed_reg));
  assign result_index_o = index_reg;
  assign mismatch_o = mismatch_nominal | mismatch_hot_on | mismatch_dead_on | mismatch_valid |
      mismatch_result;

  // N_CORES, N_ENG and N_OUT size no checked field, and only the carry of the tolerance end counts
  wire unused_ok = &{
    1'b0, N_CORES[0], N_ENG[0], N_OUT[0], data_i[31:30], tolerance_end[`TK_TAG_CYC_W-1:0]
  };

endmodule
