// Coincidence unit checker

`include "tk_defs.vh"

module tk_coinc_chk #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS
) (
    input                      clk,
    input                      rst_n,
    input                      local_rst_i,
    input                      settle_i,
    input                      commit_inhibit_i,
    input                      unit_inhibit_i,
    input                      flush_i,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input                      evt_valid_o,
    input [`TK_TIMEBASE_W-1:0] evt_t0_o,
    input                      window_busy_o,
    input                      heartbeat_o,
    input                      window_legal,
    input                      open_now,
    input                      in_window,
    input [     `TK_WIN_W-1:0] window_len,
    input [     2*N_TILES-1:0] acd_stretched
);

  // Count cycles since the last heartbeat
  reg [7:0] quiet_reg;
  always @(posedge clk) begin
    if (!rst_n || heartbeat_o || !window_legal || local_rst_i) quiet_reg <= 8'd0;
    else if (quiet_reg != 8'hFF) quiet_reg <= quiet_reg + 8'd1;
  end

  // Track whether the time base has run one cycle per cycle since reset
  reg [`TK_TIMEBASE_W-1:0] last_timebase_reg;
  reg                      timebase_steady_reg;
  always @(posedge clk) begin
    last_timebase_reg <= timebase_i;
    if (!rst_n) timebase_steady_reg <= 1'b0;
    else timebase_steady_reg <= 1'b1;
  end
  wire timebase_steps = timebase_steady_reg & (timebase_i == last_timebase_reg + 1'b1);

  // Heartbeat at least once every 64 cycles while the window control is legal, and never without it
  a_heartbeat :
  assert property (@(posedge clk) disable iff (!rst_n) quiet_reg < 8'd64);
  a_no_beat_illegal :
  assert property (@(posedge clk) disable iff (!rst_n) !window_legal |=> !heartbeat_o);

  // A window opens only when idle, re-armed and not inhibited
  a_open_inhibit :
  assert property (@(posedge clk) disable iff (!rst_n)
      open_now |-> !(commit_inhibit_i || unit_inhibit_i || local_rst_i || settle_i));
  a_open_idle :
  assert property (@(posedge clk) disable iff (!rst_n) open_now |-> !in_window && !evt_valid_o);

  // The event is handed over in the re-arm cycle, at least two cycles apart
  a_valid_busy :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid_o |-> window_busy_o);
  a_valid_apart :
  assert property (@(posedge clk) disable iff (!rst_n) evt_valid_o |=> !evt_valid_o);
  a_valid_t0 :
  assert property (@(posedge clk) disable iff (!rst_n)
      evt_valid_o && timebase_steps |-> evt_t0_o + `TK_TIMEBASE_W'(window_len) == timebase_i);

  // A flush or a local reset leaves the stretchers empty
  a_clear_stretch :
  assert property (@(posedge clk) disable iff (!rst_n) flush_i || local_rst_i |=> acd_stretched == '0);

  // Cover the interesting window cases
  c_open_single :
  cover property (@(posedge clk) open_now && window_len == 1);
  c_open_full :
  cover property (@(posedge clk) open_now && window_len == `TK_WIN_MAX);
  c_reset_in_window :
  cover property (@(posedge clk) in_window && local_rst_i);
  c_back_to_back :
  cover property (@(posedge clk) evt_valid_o ##2 evt_valid_o);

endmodule

bind tk_coinc tk_coinc_chk #(
    .N_TILES (N_TILES),
    .N_TOWERS(N_TOWERS)
) u_coinc_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .local_rst_i     (local_rst_i),
    .settle_i        (settle_i),
    .commit_inhibit_i(commit_inhibit_i),
    .unit_inhibit_i  (unit_inhibit_i),
    .flush_i         (flush_i),
    .timebase_i      (timebase_i),
    .evt_valid_o     (evt_valid_o),
    .evt_t0_o        (evt_t0_o),
    .window_busy_o   (window_busy_o),
    .heartbeat_o     (heartbeat_o),
    .window_legal    (window_legal),
    .open_now        (u_window.open_now),
    .in_window       (u_window.in_window),
    .window_len      (u_window.window_len),
    .acd_stretched   ({unavail_stretched, tile_stretched})
);
