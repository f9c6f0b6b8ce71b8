// Top-level cover points

`include "tk_defs.vh"

module tk_cover_chk #(
    parameter N_TILES = `TK_N_TILES,
    parameter NU      = `TK_N_UNITS
) (
    input                                clk,
    input                                rst_n,
    input [                      NU-1:0] unit_rst,
    input                                decide_stb,
    input [          `TK_CLASS_W-1:0]    decide_class,
    input                                busy_i,
    input [            `TK_CNT_W-1:0]    tmr_mismatch_count,
    input                                window_busy,
    input [`TK_N_TOWERS*`TK_LINK_CNT_W-1:0] link_crc_errors,
    input [               2*N_TILES-1:0] hm_dead,
    input [               2*N_TILES-1:0] hm_hot,
    input                                spk_overflow,
    input [       `TK_TIMEBASE_W-1:0]    timebase
);

  // Track the steps of the counters that the cover points watch
  reg [`TK_CNT_W-1:0] last_mismatch_reg;
  reg [`TK_N_TOWERS*`TK_LINK_CNT_W-1:0] last_crc_errors_reg;
  reg [`TK_TIMEBASE_W-1:0] last_timebase_reg;
  reg [15:0] busy_run_reg;
  reg [6:0] since_crc_error_reg;
  always @(posedge clk) begin
    last_mismatch_reg <= tmr_mismatch_count;
    last_crc_errors_reg <= link_crc_errors;
    last_timebase_reg <= timebase;
    if (!rst_n || !busy_i) busy_run_reg <= 16'd0;
    else if (busy_run_reg != 16'hFFFF) busy_run_reg <= busy_run_reg + 16'd1;
    if (!rst_n) since_crc_error_reg <= 7'h7F;
    else if (crc_error) since_crc_error_reg <= 7'd0;
    else if (since_crc_error_reg != 7'h7F) since_crc_error_reg <= since_crc_error_reg + 7'd1;
  end

  wire upset_corrected = tmr_mismatch_count != last_mismatch_reg;
  wire crc_error = link_crc_errors != last_crc_errors_reg;

  // Pair the readouts of each tile: A is even, B is odd
  wire [N_TILES-1:0] a_dead_b_hot;
  genvar tile;
  generate
    for (tile = 0; tile < N_TILES; tile = tile + 1) begin : g_tile
      assign a_dead_b_hot[tile] = hm_dead[2*tile] && hm_hot[2*tile+1];
    end
  endgenerate

  // Decision classes
  c_class_accepted :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_stb && decide_class == `TK_CLASS_ACCEPTED);
  c_class_no_engine :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_stb && decide_class == `TK_CLASS_NO_ENGINE);
  c_class_prescaled :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_stb && decide_class == `TK_CLASS_PRESCALED);
  c_class_dead :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_stb && decide_class == `TK_CLASS_DEAD);
  c_class_policy :
  cover property (@(posedge clk) disable iff (!rst_n)
      decide_stb && decide_class == `TK_CLASS_POLICY);

  // Local reset of each watched unit
  c_local_reset_cond :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_COND]);
  c_local_reset_link :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_LINK]);
  c_local_reset_health :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_HEALTH]);
  c_local_reset_coinc :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_COINC]);
  c_local_reset_spike :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_SPIKE]);
  c_local_reset_l1 :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_L1]);
  c_local_reset_l2 :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_L2]);
  c_local_reset_trigger :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_TRIGGER]);
  c_local_reset_cfg :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_CFG]);
  c_local_reset_evt_out :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_EVT_OUT]);
`ifdef TK_UNIT_COUNT
  c_local_reset_count :
  cover property (@(posedge clk) disable iff (!rst_n) unit_rst[`TK_UNIT_COUNT]);
`endif

  // Corner cases of the requirements
  // A bad frame is counted at its end, before the tower delay brings its
  // unknown marker to the window, so look back 64 cycles from the window
  c_crc_error_mid_event :
  cover property (@(posedge clk) disable iff (!rst_n) window_busy && since_crc_error_reg < 7'd64);
  c_busy_held_upset :
  cover property (@(posedge clk) disable iff (!rst_n) busy_run_reg >= 16'd1000 && upset_corrected);
  c_a_dead_b_chatters :
  cover property (@(posedge clk) disable iff (!rst_n) |a_dead_b_hot);
  c_spike_queue_saturated :
  cover property (@(posedge clk) disable iff (!rst_n) spk_overflow);
  c_timebase_wrap :
  cover property (@(posedge clk) disable iff (!rst_n)
      timebase == {`TK_TIMEBASE_W{1'b0}} && last_timebase_reg == {`TK_TIMEBASE_W{1'b1}});

endmodule

bind tk_top tk_cover_chk #(
    .N_TILES(N_TILES),
    .NU     (NU)
) u_cover_chk (
    .clk               (clk),
    .rst_n             (rst_sync_n),
    .unit_rst          (unit_rst),
    .decide_stb        (decide_stb),
    .decide_class      (decide_class),
    .busy_i            (busy_i),
    .tmr_mismatch_count(tmr_mismatch_count),
    .window_busy       (window_busy),
    .link_crc_errors   (link_crc_errors),
    .hm_dead           (hm_dead),
    .hm_hot            (hm_hot),
    .spk_overflow      (spk_overflow),
    .timebase          (timebase)
);
