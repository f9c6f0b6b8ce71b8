// Input conditioner

`include "tk_defs.vh"

module tk_input_cond #(
    parameter N_TILES = `TK_N_TILES
) (
    input                                clk,
    input                                rst_n,
    input                                local_rst_i,
    input                                settle_i,
    input  [              2*N_TILES-1:0] readout_i,
    input  [ 2*N_TILES*`TK_GLITCH_W-1:0] cfg_width_i,
    input  [2*N_TILES*`TK_HOLDOFF_W-1:0] cfg_holdoff_i,
    input  [           `TK_AB_WIN_W-1:0] cfg_ab_window_i,
    input                                cfg_merge_or_i,
    input  [              2*N_TILES-1:0] ro_mask_i,
    input                                flush_i,
    output [                N_TILES-1:0] tile_hit_o,
    output [                N_TILES-1:0] tile_unavail_o,
    output [              2*N_TILES-1:0] ro_pulse_o,
    output [              2*N_TILES-1:0] ro_level_o,
    output                               heartbeat_o,
    output                               tmr_mismatch_o
);

  localparam N_RO = 2 * N_TILES;
  localparam RING_W = 16;
  localparam [RING_W-1:0] RING_FIRST = {{(RING_W - 1) {1'b0}}, 1'b1};

  // Synchronizers, cleared by the local reset as well
  wire sync_rst_n = rst_n & ~local_rst_i;
  wire [N_RO-1:0] level;

  tk_sync_2ff #(
      .WIDTH(N_RO)
  ) u_sync (
      .clk    (clk),
      .rst_n  (sync_rst_n),
      .async_i(readout_i),
      .sync_o (level)
  );

  // Glitch filter and holdoff per readout
  wire [N_RO-1:0] pulse;

  genvar ro;
  generate
    for (ro = 0; ro < N_RO; ro = ro + 1) begin : g_filter
      tk_ro_filter u_filter (
          .clk        (clk),
          .rst_n      (rst_n),
          .local_rst_i(local_rst_i),
          .level_i    (level[ro]),
          .width_i    (cfg_width_i[`TK_GLITCH_W*ro+:`TK_GLITCH_W]),
          .holdoff_i  (cfg_holdoff_i[`TK_HOLDOFF_W*ro+:`TK_HOLDOFF_W]),
          .pulse_o    (pulse[ro])
      );
    end
  endgenerate

  // A/B merge per tile
  wire [N_TILES-1:0] unavail;

  genvar tile;
  generate
    for (tile = 0; tile < N_TILES; tile = tile + 1) begin : g_merge
      tk_ab_merge u_merge (
          .clk        (clk),
          .rst_n      (rst_n),
          .local_rst_i(local_rst_i),
          .flush_i    (flush_i),
          .pulse_a_i  (pulse[2*tile]),
          .pulse_b_i  (pulse[2*tile+1]),
          .mask_a_i   (ro_mask_i[2*tile]),
          .mask_b_i   (ro_mask_i[2*tile+1]),
          .window_i   (cfg_ab_window_i),
          .merge_or_i (cfg_merge_or_i),
          .hit_o      (tile_hit_o[tile]),
          .unavail_o  (unavail[tile])
      );
    end
  endgenerate

  // Mark every tile unavailable from the first cycle of a local reset to the end of the settle time
  assign tile_unavail_o = unavail | {N_TILES{settle_i}};

  // Step ring with one token, triplicated. A ring that has lost its token or gained a
  // second keeps that fault, so the beat stops until the local reset reloads the ring.
  wire [RING_W-1:0] ring;
  wire [RING_W-1:0] ring_next = local_rst_i ? RING_FIRST : {ring[RING_W-2:0], ring[RING_W-1]};
  wire ring_mismatch;

  tk_tmr_reg #(
      .WIDTH      (RING_W),
      .RESET_VALUE(RING_FIRST)
  ) u_ring (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (ring_next),
      .q_o       (ring),
      .mismatch_o(ring_mismatch)
  );

  wire ring_legal = (ring != {RING_W{1'b0}}) && ((ring & (ring - 1'b1)) == {RING_W{1'b0}});

  // Beat when the token passes the last step
  reg  heartbeat_reg;

  always @(posedge clk) begin
    if (~rst_n | local_rst_i) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= ring[RING_W-1] & ring_legal;
    end
  end

  assign ro_pulse_o  = pulse;
  assign ro_level_o  = level;
  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = ring_mismatch;

endmodule
