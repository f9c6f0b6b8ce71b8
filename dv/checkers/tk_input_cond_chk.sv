// Input conditioner checker

`include "tk_defs.vh"

module tk_input_cond_chk #(
    parameter N_TILES = `TK_N_TILES
) (
    input                              clk,
    input                              rst_n,
    input                              local_rst_i,
    input                              settle_i,
    input [             2*N_TILES-1:0] ro_mask_i,
    input [2*N_TILES*`TK_GLITCH_W-1:0] cfg_width_i,
    input [               N_TILES-1:0] tile_hit_o,
    input [               N_TILES-1:0] tile_unavail_o,
    input [             2*N_TILES-1:0] ro_pulse_o,
    input [             2*N_TILES-1:0] ro_level_o,
    input                              heartbeat_o,
    input                              ring_legal
);

  localparam N_RO = 2 * N_TILES;
  localparam WIDTH_W = `TK_GLITCH_W;
  localparam [WIDTH_W:0] WIDTH_STEP = 1;

  // Keep the previous cycle and the heartbeat gap
  reg past_valid;
  integer since_beat;
  reg [N_RO-1:0] pulse_prev;
  reg [N_RO-1:0] level_prev;
  reg [N_TILES-1:0] live_prev;
  reg [N_TILES-1:0] both_masked_prev;
  reg local_rst_prev;

  wire [N_RO-1:0] live_pulse = ro_pulse_o & ~ro_mask_i;
  wire [N_TILES-1:0] live_tile;
  wire [N_TILES-1:0] both_masked;

  genvar tile;
  generate
    for (tile = 0; tile < N_TILES; tile = tile + 1) begin : g_tile
      assign live_tile[tile]   = live_pulse[2*tile] | live_pulse[2*tile+1];
      assign both_masked[tile] = ro_mask_i[2*tile] & ro_mask_i[2*tile+1];
    end
  endgenerate

  // Keep the widths in force for the last two fires
  reg [N_RO*WIDTH_W-1:0] width_last;
  reg [N_RO*WIDTH_W-1:0] width_before_last;
  wire [N_RO-1:0] width_rose;

  always @(posedge clk) begin
    width_last <= cfg_width_i;
    width_before_last <= width_last;
  end

  // A pulse in the next cycle fires again only on a width raised by one, so
  // compare the widths of the two fires behind a pair of pulses
  genvar ro;
  generate
    for (ro = 0; ro < N_RO; ro = ro + 1) begin : g_ro
      wire [WIDTH_W-1:0] width_second = width_last[WIDTH_W*ro+:WIDTH_W];
      wire [WIDTH_W-1:0] width_first = width_before_last[WIDTH_W*ro+:WIDTH_W];
      assign width_rose[ro] = {1'b0, width_second} == {1'b0, width_first} + WIDTH_STEP;
    end
  endgenerate

  initial begin
    past_valid = 1'b0;
    since_beat = 0;
  end

  always @(posedge clk) begin
    past_valid <= rst_n;
    // Count only running cycles, because no unit can beat while in reset
    since_beat <= (!rst_n || heartbeat_o || local_rst_i || !ring_legal) ? 0 : since_beat + 1;
    pulse_prev <= ro_pulse_o;
    level_prev <= ro_level_o;
    live_prev <= live_tile;
    both_masked_prev <= both_masked;
    local_rst_prev <= local_rst_i;
  end

  // A readout pulse lasts one cycle unless the width rose between two fires, and follows a high level
  a_pulse_single :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (ro_pulse_o & pulse_prev & ~width_rose) == '0);
  a_pulse_after_high :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (ro_pulse_o & ~level_prev) == '0);

  // A tile hit follows a pulse of a readout that was not masked
  a_hit_from_pulse :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid |-> (tile_hit_o & ~live_prev) == '0);

  // A tile with both readouts masked never hits and reads unavailable
  a_masked_unavail :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid
      |-> ((tile_unavail_o & both_masked_prev) == both_masked_prev && (tile_hit_o & both_masked_prev) == '0));

  // Every tile reads unavailable while settling
  a_settle_unavail :
  assert property (@(posedge clk) disable iff (!rst_n) settle_i |-> &tile_unavail_o);

  // A local reset leaves no pulse or hit behind
  a_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && local_rst_prev
      |-> (ro_pulse_o == '0 && tile_hit_o == '0 && ro_level_o == '0));

  // Heartbeat at least once every 64 cycles while the step ring is legal, and never without it
  a_heartbeat :
  assert property (@(posedge clk) disable iff (!rst_n) since_beat < 64);
  a_no_beat_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) !ring_legal |=> !heartbeat_o);

endmodule

bind tk_input_cond tk_input_cond_chk #(.N_TILES(N_TILES)) u_input_cond_chk (.*);
