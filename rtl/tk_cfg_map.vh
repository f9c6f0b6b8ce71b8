// Configuration set layout

// Included inside a module that declares N_TILES, N_TOWERS, N_CORES, N_OUT
// and N_ENG, so the functions can size the map to the build.

`define TK_CFG_IDX(addr) ($signed(({16'd0, (addr)} - {16'd0, `TK_CFG_BASE}) >> 2))

// Word classes
localparam integer TK_CFG_MODE_FIRST = `TK_CFG_IDX(`TK_REG_MODE_CFG_BASE);
localparam integer TK_CFG_PRESC_FIRST = `TK_CFG_IDX(`TK_REG_PRESCALE_BASE);
localparam integer TK_CFG_ENG_FIRST = `TK_CFG_IDX(`TK_REG_ENG_BASE);
localparam integer TK_CFG_CORE_FIRST = `TK_CFG_IDX(`TK_REG_CORE_BASE);
localparam integer TK_CFG_L2_FIRST = `TK_CFG_IDX(`TK_REG_L2_CFG0);
localparam integer TK_CFG_TOWER_FIRST = `TK_CFG_IDX(`TK_REG_TOWER_BASE);
localparam integer TK_CFG_WD_FIRST = `TK_CFG_IDX(`TK_REG_WD_TIMEOUT_BASE);
localparam integer TK_CFG_TILE_FIRST = `TK_CFG_IDX(`TK_REG_TILE_BASE);

localparam integer TK_CFG_PRESC_PER_MODE = 8;
localparam [31:0] TK_CFG_OVERRIDE_BITS = 32'h3000_3000;

// Bit mask of the fields of shadow word index
function automatic [31:0] tk_cfg_mask;
  input integer index;
  reg [31:0] towers;
  reg [31:0] engines;
  integer rel;
  begin
    towers = (N_TOWERS >= 16) ? 32'h0000_FFFF : ((32'd1 << N_TOWERS) - 32'd1);
    engines = (N_ENG >= 16) ? 32'h0000_FFFF : ((32'd1 << N_ENG) - 32'd1);
    tk_cfg_mask = 32'd0;
    if (index == `TK_CFG_IDX(`TK_REG_MODE)) tk_cfg_mask = 32'h0000_0003;
    else if (index == `TK_CFG_IDX(`TK_REG_LATENCY)) tk_cfg_mask = 32'h0000_00FF;
    else if (index == `TK_CFG_IDX(`TK_REG_WINDOWS)) tk_cfg_mask = 32'h3F3F_3F3F;
    else if (index == `TK_CFG_IDX(`TK_REG_MERGE)) tk_cfg_mask = 32'h0000_010F;
    else if (index == `TK_CFG_IDX(`TK_REG_POLICY)) tk_cfg_mask = 32'h0000_007F;
    else if (index == `TK_CFG_IDX(`TK_REG_CAL_PERIOD)) tk_cfg_mask = 32'h00FF_FFFF;
    else if (index == `TK_CFG_IDX(`TK_REG_PATTERN_MASK)) tk_cfg_mask = towers;
    else if (index == `TK_CFG_IDX(`TK_REG_TIME_NOMINAL)) tk_cfg_mask = 32'h07FF_FFFF;
    else if (index == `TK_CFG_IDX(`TK_REG_TIME_TOLERANCE)) tk_cfg_mask = 32'h00FF_FFFF;
    else if (index == `TK_CFG_IDX(`TK_REG_HM_WINDOW)) tk_cfg_mask = 32'h0000_FFFF;
    else if (index >= `TK_CFG_IDX(`TK_REG_HM_HOT_ON) && index <= `TK_CFG_IDX(`TK_REG_HM_STUCK))
      tk_cfg_mask = 32'h00FF_FFFF;
    else if (index == `TK_CFG_IDX(`TK_REG_HM_CTRL)) tk_cfg_mask = 32'h0000_0001;
    else if (index == `TK_CFG_IDX(`TK_REG_WD_CTRL)) tk_cfg_mask = 32'hFFFF_FF0F;
    else if (index >= TK_CFG_MODE_FIRST && index < TK_CFG_MODE_FIRST + 2 * `TK_N_MODES) begin
      rel = index - TK_CFG_MODE_FIRST;
      tk_cfg_mask = (rel % 2 == 0) ? 32'h3F01_FFFF : (32'hFFFF_0000 | engines);
    end else if (index >= TK_CFG_PRESC_FIRST &&
                 index < TK_CFG_PRESC_FIRST + TK_CFG_PRESC_PER_MODE * `TK_N_MODES) begin
      rel = (index - TK_CFG_PRESC_FIRST) % TK_CFG_PRESC_PER_MODE;
      tk_cfg_mask = ((2 * rel < N_ENG) ? 32'h0000_FFFF : 32'd0) |
                    ((2 * rel + 1 < N_ENG) ? 32'hFFFF_0000 : 32'd0);
    end else if (index >= TK_CFG_ENG_FIRST && index < TK_CFG_ENG_FIRST + 2 * N_ENG)
      tk_cfg_mask = 32'hFFFF_FFFF;
    else if (index >= TK_CFG_CORE_FIRST && index < TK_CFG_CORE_FIRST + 2 * N_CORES) begin
      rel = index - TK_CFG_CORE_FIRST;
      tk_cfg_mask = (rel % 2 == 0) ? 32'hFFFF_FFFF : 32'h0000_0F0F;
    end else if (index == TK_CFG_L2_FIRST) tk_cfg_mask = 32'hFFFF_FFFF;
    else if (index == TK_CFG_L2_FIRST + 1) tk_cfg_mask = 32'h0000_0F0F;
    else if (index >= TK_CFG_TOWER_FIRST && index < TK_CFG_TOWER_FIRST + N_TOWERS)
      tk_cfg_mask = 32'h0000_003F;
    else if (index >= TK_CFG_WD_FIRST && index < TK_CFG_WD_FIRST + `TK_N_UNITS)
      tk_cfg_mask = 32'h0000_FFFF;
    else if (index >= TK_CFG_TILE_FIRST && index < TK_CFG_TILE_FIRST + 2 * N_TILES) begin
      rel = index - TK_CFG_TILE_FIRST;
      tk_cfg_mask = (rel % 2 == 0) ? 32'h33FF_33FF : (32'h0000_003F | (towers << 16));
    end
  end
endfunction

// Reset value of shadow word index
function automatic [31:0] tk_cfg_default;
  input integer index;
  integer rel;
  integer mode;
  begin
    tk_cfg_default = 32'd0;
    if (index == `TK_CFG_IDX(`TK_REG_MODE)) tk_cfg_default = {30'd0, `TK_DEF_MODE};
    else if (index == `TK_CFG_IDX(`TK_REG_LATENCY)) tk_cfg_default = {24'd0, `TK_DEF_LATENCY};
    else if (index == `TK_CFG_IDX(`TK_REG_WINDOWS))
      tk_cfg_default = {
        2'd0,
        `TK_DEF_CAL_STRETCH,
        2'd0,
        `TK_DEF_TKR_STRETCH,
        2'd0,
        `TK_DEF_ACD_STRETCH,
        2'd0,
        `TK_DEF_WINDOW
      };
    else if (index == `TK_CFG_IDX(`TK_REG_MERGE)) tk_cfg_default = {28'd0, `TK_DEF_AB_WINDOW};
    else if (index == `TK_CFG_IDX(`TK_REG_POLICY)) tk_cfg_default = {25'd0, `TK_DEF_POLICY};
    else if (index == `TK_CFG_IDX(`TK_REG_TIME_NOMINAL))
      tk_cfg_default = {5'd0, `TK_DEF_TIME_NOMINAL};
    else if (index == `TK_CFG_IDX(`TK_REG_TIME_TOLERANCE))
      tk_cfg_default = {8'd0, `TK_DEF_TIME_TOLERANCE};
    else if (index == `TK_CFG_IDX(`TK_REG_HM_WINDOW)) tk_cfg_default = {16'd0, `TK_DEF_HM_WINDOW};
    else if (index == `TK_CFG_IDX(`TK_REG_HM_HOT_ON)) tk_cfg_default = {8'd0, `TK_DEF_HM_HOT_ON};
    else if (index == `TK_CFG_IDX(`TK_REG_HM_HOT_OFF)) tk_cfg_default = {8'd0, `TK_DEF_HM_HOT_OFF};
    else if (index == `TK_CFG_IDX(`TK_REG_HM_STUCK)) tk_cfg_default = {8'd0, `TK_DEF_HM_STUCK};
    else if (index == `TK_CFG_IDX(`TK_REG_HM_CTRL)) tk_cfg_default = 32'd1;
    else if (index == `TK_CFG_IDX(`TK_REG_WD_CTRL))
      tk_cfg_default = {`TK_DEF_WD_WINDOW, 4'd0, `TK_DEF_WD_LIMIT};
    else if (index >= TK_CFG_MODE_FIRST && index < TK_CFG_MODE_FIRST + 2 * `TK_N_MODES) begin
      rel  = index - TK_CFG_MODE_FIRST;
      mode = rel / 2;
      if (rel % 2 == 0) begin
        case (mode)
          0: tk_cfg_default = 32'h0701_8010;
          1: tk_cfg_default = 32'h3100_8010;
          2: tk_cfg_default = 32'h0500_C030;
          default: tk_cfg_default = 32'h0701_8010;
        endcase
      end else begin
        case (mode)
          0: tk_cfg_default = 32'h0060_0007;
          1: tk_cfg_default = 32'h0060_0018;
          2: tk_cfg_default = 32'h00C0_0003;
          default: tk_cfg_default = 32'h0030_0007;
        endcase
      end
    end else if (index >= TK_CFG_ENG_FIRST && index < TK_CFG_ENG_FIRST + 2 * N_ENG) begin
      rel = index - TK_CFG_ENG_FIRST;
      case (rel)
        0: tk_cfg_default = 32'h0000_0004;
        1: tk_cfg_default = 32'h0000_0002;
        2: tk_cfg_default = 32'h0000_0010;
        4: tk_cfg_default = 32'h0001_0001;
        5: tk_cfg_default = 32'h0000_0002;
        6: tk_cfg_default = 32'h0000_0040;
        8: tk_cfg_default = 32'h0000_0080;
        default: tk_cfg_default = 32'd0;
      endcase
    end else if (index >= TK_CFG_CORE_FIRST && index < TK_CFG_CORE_FIRST + 2 * N_CORES) begin
      rel = index - TK_CFG_CORE_FIRST;
      tk_cfg_default = (rel % 2 == 0) ? {16'd0, `TK_DEF_CORE_THRESHOLD} :
          {20'd0, `TK_DEF_CORE_REFRACTORY, 4'd0, `TK_DEF_CORE_LEAK};
    end else if (index == TK_CFG_L2_FIRST) tk_cfg_default = {16'd0, `TK_DEF_L2_THRESHOLD};
    else if (index == TK_CFG_L2_FIRST + 1)
      tk_cfg_default = {20'd0, `TK_DEF_CORE_REFRACTORY, 4'd0, `TK_DEF_CORE_LEAK};
    else if (index >= TK_CFG_WD_FIRST && index < TK_CFG_WD_FIRST + `TK_N_UNITS)
      tk_cfg_default = {16'd0, `TK_DEF_WD_TIMEOUT};
    else if (index >= TK_CFG_TILE_FIRST && index < TK_CFG_TILE_FIRST + 2 * N_TILES) begin
      rel = index - TK_CFG_TILE_FIRST;
      tk_cfg_default = (rel % 2 == 0) ?
          {6'd0, `TK_DEF_HOLDOFF, `TK_DEF_GLITCH, 6'd0, `TK_DEF_HOLDOFF, `TK_DEF_GLITCH} :
          ((32'd1 << (16 + (rel / 2) % 16)) & tk_cfg_mask(index));
    end
    tk_cfg_default = tk_cfg_default & tk_cfg_mask(index);
  end
endfunction

// Ground override fields, kept by a safe load
function automatic [31:0] tk_cfg_keep;
  input integer index;
  begin
    if (index >= TK_CFG_TILE_FIRST && index < TK_CFG_TILE_FIRST + 2 * N_TILES &&
        (index - TK_CFG_TILE_FIRST) % 2 == 0)
      tk_cfg_keep = TK_CFG_OVERRIDE_BITS;
    else tk_cfg_keep = 32'd0;
  end
endfunction

// Number of set bits
function automatic integer tk_cfg_popcount;
  input [31:0] value;
  integer bit_index;
  begin
    tk_cfg_popcount = 0;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1)
    if (value[bit_index]) tk_cfg_popcount = tk_cfg_popcount + 1;
  end
endfunction

// Position of a field bit among the set bits of its mask
function automatic integer tk_cfg_rank;
  input [31:0] mask;
  input integer field_bit;
  integer bit_index;
  begin
    tk_cfg_rank = 0;
    for (bit_index = 0; bit_index < field_bit; bit_index = bit_index + 1)
    if (mask[bit_index]) tk_cfg_rank = tk_cfg_rank + 1;
  end
endfunction

// Packed form of a word under a mask
function automatic [31:0] tk_cfg_pack;
  input [31:0] value;
  input [31:0] mask;
  integer bit_index;
  integer fill;
  begin
    tk_cfg_pack = 32'd0;
    fill = 0;
    for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1)
    if (mask[bit_index]) begin
      tk_cfg_pack[fill] = value[bit_index];
      fill = fill + 1;
    end
  end
endfunction
