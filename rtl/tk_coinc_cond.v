// Coincidence condition stage

`include "tk_defs.vh"

module tk_coinc_cond #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS
) (
    input                                clk,
    input                                rst_n,
    input                                flush_i,
    input                                restart_i,
    input      [            N_TILES-1:0] tile_i,
    input      [            N_TILES-1:0] unavail_i,
    input      [N_TOWERS*`TK_LAYERS-1:0] tkr_x_i,
    input      [N_TOWERS*`TK_LAYERS-1:0] tkr_y_i,
    input      [           N_TOWERS-1:0] cal_low_i,
    input      [           N_TOWERS-1:0] cal_high_i,
    input      [           N_TOWERS-1:0] unknown_i,
    input      [   N_TILES*N_TOWERS-1:0] cfg_veto_map_i,
    input      [         `TK_OPEN_W-1:0] cfg_opener_en_i,
    input      [   `TK_CAL_PERIOD_W-1:0] cfg_cal_period_i,
    input      [           N_TOWERS-1:0] cfg_pattern_mask_i,
    output reg                           open_rise_o,
    output reg [ `TK_SUM_UNKNOWN_VETO:0] cond_o,
    output                               tmr_mismatch_o
);

  localparam COND_W = `TK_SUM_UNKNOWN_VETO + 1;

  integer t;
  integer tw;
  integer i;

  // Find three coincident layers in a row
  reg [N_TOWERS-1:0] track_next;
  reg [`TK_LAYERS-1:0] layer_coinc;

  always @* begin
    for (tw = 0; tw < N_TOWERS; tw = tw + 1) begin
      layer_coinc = tkr_x_i[tw*`TK_LAYERS+:`TK_LAYERS] & tkr_y_i[tw*`TK_LAYERS+:`TK_LAYERS];
      track_next[tw] = 1'b0;
      for (i = 0; i + 2 < `TK_LAYERS; i = i + 1) begin
        track_next[tw] = track_next[tw] | (layer_coinc[i] & layer_coinc[i+1] & layer_coinc[i+2]);
      end
    end
  end

  // Apply the veto map
  reg [N_TOWERS-1:0] veto_next;
  reg [N_TOWERS-1:0] unknown_veto_next;

  always @* begin
    for (tw = 0; tw < N_TOWERS; tw = tw + 1) begin
      veto_next[tw] = 1'b0;
      unknown_veto_next[tw] = 1'b0;
      for (t = 0; t < N_TILES; t = t + 1) begin
        veto_next[tw] = veto_next[tw] | (cfg_veto_map_i[t*N_TOWERS+tw] & tile_i[t]);
        unknown_veto_next[tw] = unknown_veto_next[tw] | (cfg_veto_map_i[t*N_TOWERS+tw] & unavail_i[t]);
      end
    end
  end

  // Match the tower pattern
  wire pattern_next = (|cfg_pattern_mask_i) & (&(track_next | ~cfg_pattern_mask_i));

  // Decode the period a cycle ahead, and count from P down to 2, so the period
  // takes no decrement on its way in. The active set is stable for a cycle before
  // a flush. The decoded period reloads every cycle and loads through reset as well,
  // because the first cycle after reset restarts the count from it.
  localparam PERIOD_W = `TK_CAL_PERIOD_W;
  localparam DECODE_W = PERIOD_W + 2;

  wire [PERIOD_W-1:0] period_reg;
  wire period_one_reg;
  wire period_on_reg;
  wire period_mismatch;

  tk_tmr_reg #(
      .WIDTH(DECODE_W)
  ) u_period (
      .clk(clk),
      .rst_n(1'b1),
      .load_i(1'b1),
      .d_i({
        cfg_cal_period_i,
        cfg_cal_period_i == {{(PERIOD_W - 1) {1'b0}}, 1'b1},
        |cfg_cal_period_i
      }),
      .q_o({period_reg, period_one_reg, period_on_reg}),
      .mismatch_o(period_mismatch)
  );

  // Count down to the next pulse, restarting at a host or safe flush and after reset.
  // The count and its flags are triplicated, because an upset would shift every later
  // pulse. The voted values keep the register names.
  wire restart_reg;
  wire [PERIOD_W-1:0] remain_reg;
  wire periodic_reg;
  wire restart = restart_i | restart_reg;
  wire reload = restart | periodic_reg;
  wire remain_due = (remain_reg == {{(PERIOD_W - 2) {1'b0}}, 2'b10});
  wire periodic_next = period_on_reg & (reload ? period_one_reg : remain_due);
  wire pulse_mismatch;
  wire remain_mismatch;

  tk_tmr_reg #(
      .WIDTH      (2),
      .RESET_VALUE(2'b10)
  ) u_pulse_flags (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({1'b0, periodic_next}),
      .q_o       ({restart_reg, periodic_reg}),
      .mismatch_o(pulse_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(PERIOD_W)
  ) u_pulse_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (reload ? period_reg : remain_reg - 1'b1),
      .q_o       (remain_reg),
      .mismatch_o(remain_mismatch)
  );

  // Hold the condition stage, which is also the edge detector history
  reg [N_TOWERS-1:0] track_reg;
  reg [N_TOWERS-1:0] cal_low_reg;
  reg [N_TOWERS-1:0] cal_high_reg;
  reg [ N_TILES-1:0] tile_reg;
  reg                pattern_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      track_reg <= {N_TOWERS{1'b0}};
      cal_low_reg <= {N_TOWERS{1'b0}};
      cal_high_reg <= {N_TOWERS{1'b0}};
      tile_reg <= {N_TILES{1'b0}};
      pattern_reg <= 1'b0;
    end else begin
      track_reg <= track_next;
      cal_low_reg <= cal_low_i;
      cal_high_reg <= cal_high_i;
      tile_reg <= tile_i;
      pattern_reg <= pattern_next;
    end
  end

  // Detect rises against the history, which the flush clears
  wire keep = ~flush_i;
  wire [N_TOWERS-1:0] track_rise = track_next & ~(track_reg &{N_TOWERS{keep}});
  wire [N_TOWERS-1:0] cal_low_rise = cal_low_i & ~(cal_low_reg &{N_TOWERS{keep}});
  wire [N_TOWERS-1:0] cal_high_rise = cal_high_i & ~(cal_high_reg &{N_TOWERS{keep}});
  wire [N_TILES-1:0] tile_rise = tile_i & ~(tile_reg &{N_TILES{keep}});
  wire pattern_rise = pattern_next & ~(pattern_reg & keep);
  wire periodic_rise = periodic_next & ~(periodic_reg & keep);

  // Combine the enabled openers for the next cycle
  wire open_rise_next = (cfg_opener_en_i[`TK_OPEN_TRACK] & (|track_rise)) |
      (cfg_opener_en_i[`TK_OPEN_CAL_LOW] & (|cal_low_rise)) |
      (cfg_opener_en_i[`TK_OPEN_CAL_HIGH] & (|cal_high_rise)) |
      (cfg_opener_en_i[`TK_OPEN_TILE] & (|tile_rise)) |
      (cfg_opener_en_i[`TK_OPEN_PERIODIC] & periodic_rise) |
      (cfg_opener_en_i[`TK_OPEN_PATTERN] & pattern_rise);

  // Reduce the summary conditions for the next cycle
  reg [COND_W-1:0] cond_next;

  always @* begin
    cond_next = {COND_W{1'b0}};
    cond_next[`TK_SUM_TRACK] = |track_next;
    cond_next[`TK_SUM_TRACK_VETOED] = |(track_rise & veto_next);
    cond_next[`TK_SUM_TRACK_CLEAR] = |(track_rise & ~veto_next & ~unknown_veto_next);
    cond_next[`TK_SUM_CAL_LOW] = |cal_low_i;
    cond_next[`TK_SUM_CAL_HIGH] = |cal_high_i;
    cond_next[`TK_SUM_TILE] = |tile_i;
    cond_next[`TK_SUM_PERIODIC] = periodic_next;
    cond_next[`TK_SUM_PATTERN] = pattern_next;
    cond_next[`TK_SUM_UNKNOWN_TOWER] = |unknown_i;
    cond_next[`TK_SUM_UNKNOWN_VETO] = |(track_rise & unknown_veto_next);
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      open_rise_o <= 1'b0;
      cond_o <= {COND_W{1'b0}};
    end else begin
      open_rise_o <= open_rise_next;
      cond_o <= cond_next;
    end
  end

  assign tmr_mismatch_o = period_mismatch | pulse_mismatch | remain_mismatch;

endmodule
