// Alignment and coincidence

`include "tk_defs.vh"

module tk_coinc #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,

    input [N_TILES-1:0] tile_hit_i,
    input [N_TILES-1:0] tile_unavail_i,

    /* verilator lint_off UNUSEDSIGNAL */  // changes are found from the tower state itself
    input [               N_TOWERS-1:0] frame_stb_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input [               N_TOWERS-1:0] tower_known_i,
    input [             N_TOWERS*8-1:0] tkr_x_i,
    input [             N_TOWERS*8-1:0] tkr_y_i,
    input [             N_TOWERS*8-1:0] cal_lo_i,
    input [             N_TOWERS*8-1:0] cal_hi_i,
    /* verilator lint_off UNUSEDSIGNAL */  // FE_ERROR already clears tower_known
    input [N_TOWERS*`TK_FE_FLAGS_W-1:0] fe_flags_i,
    /* verilator lint_on UNUSEDSIGNAL */

    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input                      flywheel_i,
    input                      commit_inhibit_i,
    input                      unit_inhibit_i,
    input                      flush_i,
    input                      restart_i,

    input [ N_TILES*`TK_DELAY_W-1:0] cfg_tile_delay_i,
    input [N_TOWERS*`TK_DELAY_W-1:0] cfg_tower_delay_i,
    input [    N_TILES*N_TOWERS-1:0] cfg_veto_map_i,
    input [           `TK_WIN_W-1:0] cfg_window_i,
    input [           `TK_WIN_W-1:0] cfg_acd_stretch_i,
    input [           `TK_WIN_W-1:0] cfg_tkr_stretch_i,
    input [           `TK_WIN_W-1:0] cfg_cal_stretch_i,
    input [                     7:0] cfg_cal_low_i,
    input [                     7:0] cfg_cal_high_i,
    input [          `TK_OPEN_W-1:0] cfg_opener_en_i,
    input [    `TK_CAL_PERIOD_W-1:0] cfg_cal_period_i,
    input [            N_TOWERS-1:0] cfg_pattern_mask_i,

    output                                       evt_valid_o,
    output [                 `TK_TIMEBASE_W-1:0] evt_t0_o,
    output [                   `TK_FE_SUM_W-1:0] evt_summary_o,
    output                                       window_busy_o,
    output [N_TILES+(`TK_LAYERS+2)*N_TOWERS-1:0] spike_in_o,

    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam LAYERS = `TK_LAYERS;
  localparam TOWER_W = 2 * LAYERS + 3;
  localparam STRETCH_W = `TK_WIN_W - 1;
  localparam SPK_TKR_BASE = N_TILES;
  localparam SPK_CAL_BASE = N_TILES + LAYERS * N_TOWERS;
  localparam BEAT_W = 4;

  // Clear the delay lines and stretchers on a flush or a local reset
  wire clear = flush_i | local_rst_i;

  // Run the beat stamp, triplicated because the heartbeat follows it
  wire [BEAT_W-1:0] stamp;
  wire stamp_mismatch;

  tk_tmr_reg #(
      .WIDTH(BEAT_W)
  ) u_stamp (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (stamp + 1'b1),
      .q_o       (stamp),
      .mismatch_o(stamp_mismatch)
  );

  // Count the cycles since the last clear or reset, saturating above the longest
  // delay. Every tower delay reads its output through this count, so it is
  // triplicated.
  wire [`TK_DELAY_W-1:0] age;
  wire age_full = &age;
  wire [`TK_DELAY_W-1:0] age_next = (!rst_n || clear) ? {{(`TK_DELAY_W - 1) {1'b0}}, 1'b1} :
      age_full ? age : age + 1'b1;
  wire age_mismatch;

  tk_tmr_reg #(
      .WIDTH      (`TK_DELAY_W),
      .RESET_VALUE(1)
  ) u_age (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (age_next),
      .q_o       (age),
      .mismatch_o(age_mismatch)
  );

  // Delay each tile hit with its unavailable flag
  wire [N_TILES-1:0] tile_delayed;
  wire [N_TILES-1:0] unavail_delayed;

  genvar t;
  generate
    for (t = 0; t < N_TILES; t = t + 1) begin : g_tile
      tk_tile_delay #(
          .WIDTH(2),
          .DEPTH(`TK_DELAY_MAX)
      ) u_delay (
          .clk    (clk),
          .rst_n  (rst_n),
          .clear_i(clear),
          .delay_i(cfg_tile_delay_i[t*`TK_DELAY_W+:`TK_DELAY_W]),
          .data_i ({tile_unavail_i[t], tile_hit_i[t]}),
          .data_o ({unavail_delayed[t], tile_delayed[t]})
      );
    end
  endgenerate

  // Delay each tower state, with its calorimeter flags taken on arrival and
  // registered in the first stage
  wire [N_TOWERS*LAYERS-1:0] x_delayed;
  wire [N_TOWERS*LAYERS-1:0] y_delayed;
  wire [       N_TOWERS-1:0] cal_low_delayed;
  wire [       N_TOWERS-1:0] cal_high_delayed;
  wire [       N_TOWERS-1:0] known_delayed;

  genvar tw;
  generate
    for (tw = 0; tw < N_TOWERS; tw = tw + 1) begin : g_tower
      wire cal_low_flag = tower_known_i[tw] & (cal_lo_i[tw*8+:8] >= cfg_cal_low_i);
      wire cal_high_flag = tower_known_i[tw] & (cal_hi_i[tw*8+:8] >= cfg_cal_high_i);
      wire [TOWER_W-1:0] state_delayed;

      tk_tower_delay #(
          .STATE_W(TOWER_W),
          .DEPTH  (`TK_DELAY_MAX)
      ) u_delay (
          .clk(clk),
          .rst_n(rst_n),
          .clear_i(clear),
          .delay_i(cfg_tower_delay_i[tw*`TK_DELAY_W+:`TK_DELAY_W]),
          .age_next_i(age_next),
          .state_i({
            cal_high_flag,
            cal_low_flag,
            tkr_y_i[tw*LAYERS+:LAYERS],
            tkr_x_i[tw*LAYERS+:LAYERS],
            tower_known_i[tw]
          }),
          .state_o(state_delayed)
      );

      assign known_delayed[tw] = state_delayed[0];
      assign x_delayed[tw*LAYERS+:LAYERS] = state_delayed[1+:LAYERS];
      assign y_delayed[tw*LAYERS+:LAYERS] = state_delayed[1+LAYERS+:LAYERS];
      assign cal_low_delayed[tw] = state_delayed[1+2*LAYERS];
      assign cal_high_delayed[tw] = state_delayed[2+2*LAYERS];
    end
  endgenerate

  // Hand the aligned signals to the spike encoder
  assign spike_in_o[N_TILES-1:0] = tile_delayed;
  assign spike_in_o[SPK_TKR_BASE+:LAYERS*N_TOWERS] = x_delayed & y_delayed;

  generate
    for (tw = 0; tw < N_TOWERS; tw = tw + 1) begin : g_spike_cal
      assign spike_in_o[SPK_CAL_BASE+2*tw]   = cal_low_delayed[tw];
      assign spike_in_o[SPK_CAL_BASE+2*tw+1] = cal_high_delayed[tw];
    end
  endgenerate

  // Turn stretch lengths into reload values
  function [STRETCH_W-1:0] reload_of;
    input [`TK_WIN_W-1:0] length;
    begin
      if (length == {`TK_WIN_W{1'b0}}) begin
        reload_of = {STRETCH_W{1'b0}};
      end else if (length > `TK_WIN_MAX) begin
        reload_of = {STRETCH_W{1'b1}};
      end else begin
        reload_of = length[STRETCH_W-1:0] - 1'b1;
      end
    end
  endfunction

  wire [      STRETCH_W-1:0] acd_reload = reload_of(cfg_acd_stretch_i);
  wire [      STRETCH_W-1:0] tkr_reload = reload_of(cfg_tkr_stretch_i);
  wire [      STRETCH_W-1:0] cal_reload = reload_of(cfg_cal_stretch_i);
  wire [      STRETCH_W-1:0] unknown_reload = (tkr_reload > cal_reload) ? tkr_reload : cal_reload;

  // Stretch every delayed signal
  wire [        N_TILES-1:0] tile_stretched;
  wire [        N_TILES-1:0] unavail_stretched;
  wire [N_TOWERS*LAYERS-1:0] x_stretched;
  wire [N_TOWERS*LAYERS-1:0] y_stretched;
  wire [       N_TOWERS-1:0] cal_low_stretched;
  wire [       N_TOWERS-1:0] cal_high_stretched;
  wire [       N_TOWERS-1:0] unknown_stretched;

  tk_stretch #(
      .WIDTH(2 * N_TILES)
  ) u_stretch_acd (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear),
      .reload_i(acd_reload),
      .data_i  ({unavail_delayed, tile_delayed}),
      .data_o  ({unavail_stretched, tile_stretched})
  );

  tk_stretch #(
      .WIDTH(2 * LAYERS * N_TOWERS)
  ) u_stretch_tkr (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear),
      .reload_i(tkr_reload),
      .data_i  ({y_delayed, x_delayed}),
      .data_o  ({y_stretched, x_stretched})
  );

  tk_stretch #(
      .WIDTH(2 * N_TOWERS)
  ) u_stretch_cal (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear),
      .reload_i(cal_reload),
      .data_i  ({cal_high_delayed, cal_low_delayed}),
      .data_o  ({cal_high_stretched, cal_low_stretched})
  );

  tk_stretch #(
      .WIDTH(N_TOWERS)
  ) u_stretch_unknown (
      .clk     (clk),
      .rst_n   (rst_n),
      .clear_i (clear),
      .reload_i(unknown_reload),
      .data_i  (~known_delayed),
      .data_o  (unknown_stretched)
  );

  // Form the registered conditions
  wire                          open_rise;
  wire [`TK_SUM_UNKNOWN_VETO:0] cond;
  wire                          cond_mismatch;

  tk_coinc_cond #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS)
  ) u_cond (
      .clk               (clk),
      .rst_n             (rst_n),
      .flush_i           (flush_i),
      .restart_i         (restart_i),
      .tile_i            (tile_stretched),
      .unavail_i         (unavail_stretched),
      .tkr_x_i           (x_stretched),
      .tkr_y_i           (y_stretched),
      .cal_low_i         (cal_low_stretched),
      .cal_high_i        (cal_high_stretched),
      .unknown_i         (unknown_stretched),
      .cfg_veto_map_i    (cfg_veto_map_i),
      .cfg_opener_en_i   (cfg_opener_en_i),
      .cfg_cal_period_i  (cfg_cal_period_i),
      .cfg_pattern_mask_i(cfg_pattern_mask_i),
      .open_rise_o       (open_rise),
      .cond_o            (cond),
      .tmr_mismatch_o    (cond_mismatch)
  );

  // Run the window, which a local reset clears only from an illegal state, so that an open
  // window survives it
  wire in_reset = local_rst_i | settle_i;
  wire window_legal;
  wire window_mismatch;

  tk_trig_window u_window (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (local_rst_i),
      .open_rise_i   (open_rise),
      .cond_i        (cond),
      .flywheel_i    (flywheel_i),
      .unknown_i     (in_reset),
      .inhibit_i     (commit_inhibit_i | unit_inhibit_i | in_reset),
      .timebase_i    (timebase_i),
      .cfg_window_i  (cfg_window_i),
      .evt_valid_o   (evt_valid_o),
      .evt_t0_o      (evt_t0_o),
      .evt_summary_o (evt_summary_o),
      .window_busy_o (window_busy_o),
      .state_legal_o (window_legal),
      .tmr_mismatch_o(window_mismatch)
  );

  // Beat every 16 stamp steps while the window control is legal
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n || local_rst_i) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (stamp == {BEAT_W{1'b1}}) && window_legal;
    end
  end

  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = stamp_mismatch | age_mismatch | window_mismatch | cond_mismatch;

endmodule
