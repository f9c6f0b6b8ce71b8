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

    input                       valid_i,
    input [`TK_CFG_INDEX_W-1:0] index_i,
    input [               31:0] data_i,

    output in_range_o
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

  // Hold the earlier words that later checks compare against
  reg [`TK_TAG_CYC_W-1:0] nominal_reg;
  reg [   `TK_RATE_W-1:0] hot_on_reg;
  reg [   `TK_RATE_W-1:0] dead_on_reg;

  always @(posedge clk) begin
    if (valid_i && index_i == IDX_NOMINAL) nominal_reg <= data_i[`TK_TAG_CYC_W-1:0];
    if (valid_i && index_i == IDX_HOT_ON) hot_on_reg <= data_i[`TK_RATE_W-1:0];
    if (valid_i && index_i == IDX_DEAD_ON) dead_on_reg <= data_i[`TK_RATE_W-1:0];
  end

  // Field checks
  function automatic window_ok;
    input [`TK_WIN_W-1:0] value;
    begin
      window_ok = (value != 0) && (value <= WIN_MAX);
    end
  endfunction

  wire in_tower = (index_i >= TOWER_FIRST) && (index_i < TOWER_END);
  wire in_wd = (index_i >= WD_FIRST) && (index_i < WD_END);
  wire in_tile = (index_i >= TILE_FIRST) && ({1'b0, index_i} < TILE_END);
  wire tile_map = index_i[0];

  wire [`TK_DELAY_W-1:0] delay = data_i[`TK_DELAY_W-1:0];
  wire [`TK_TAG_CYC_W+1:0] tolerance_x4 = {data_i[`TK_TAG_CYC_W-1:0], 2'b00};

  reg ok;

  always @(*) begin
    ok = 1'b1;
    if (index_i == IDX_LATENCY) ok = (data_i[`TK_LAT_W-1:0] >= LAT_MIN);
    else if (index_i == IDX_WINDOWS)
      ok = window_ok(
        data_i[5:0]
      ) && window_ok(
        data_i[13:8]
      ) && window_ok(
        data_i[21:16]
      ) && window_ok(
        data_i[29:24]
      );
    else if (index_i == IDX_MERGE) ok = (data_i[`TK_AB_WIN_W-1:0] != 0);
    else if (index_i == IDX_NOMINAL) ok = (data_i[`TK_TAG_CYC_W-1:0] >= NOMINAL_MIN);
    else if (index_i == IDX_TOLERANCE) ok = (tolerance_x4 < {2'b00, nominal_reg});
    else if (index_i == IDX_HM_WINDOW) ok = (data_i[`TK_HM_WINDOW_W-1:0] >= HM_WINDOW_MIN);
    else if (index_i == IDX_HOT_OFF) ok = (data_i[`TK_RATE_W-1:0] <= hot_on_reg);
    else if (index_i == IDX_DEAD_OFF) ok = (data_i[`TK_RATE_W-1:0] >= dead_on_reg);
    else if (in_tower) ok = (delay <= DELAY_MAX);
    else if (in_wd) ok = (data_i[`TK_WD_TIMEOUT_W-1:0] >= TIMEOUT_MIN);
    else if (in_tile && !tile_map)
      ok = (data_i[3:0] != 0) && (data_i[19:16] != 0) &&
           (data_i[13:12] != 2'b11) && (data_i[29:28] != 2'b11);
    else if (in_tile && tile_map) ok = (delay <= DELAY_MAX);
  end

  assign in_range_o = ok;

  // N_CORES, N_ENG and N_OUT size no checked field
  wire unused_ok = &{1'b0, N_CORES[0], N_ENG[0], N_OUT[0], data_i[31:30]};

endmodule
