// Link receiver checker

`include "tk_defs.vh"

module tk_link_rx_chk (
    input                      clk,
    input                      rst_n,
    input                      local_rst_i,
    input                      settle_i,
    input                      frame_stb_o,
    input                      tower_known_o,
    input [               7:0] tkr_x_o,
    input [               7:0] tkr_y_o,
    input [               7:0] cal_lo_o,
    input [               7:0] cal_hi_o,
    input [`TK_FE_FLAGS_W-1:0] fe_flags_o,
    input                      locked_o,
    input [`TK_LINK_CNT_W-1:0] crc_errors_o,
    input [`TK_LINK_CNT_W-1:0] sync_errors_o,
    input [`TK_LINK_CNT_W-1:0] seq_errors_o,
    input [`TK_LINK_CNT_W-1:0] lock_losses_o,
    input                      heartbeat_o,
    input [               2:0] slot_reg,
    input [               1:0] bad_reg
);

  localparam CNT_W = `TK_LINK_CNT_W;
  localparam STATE_W = 1 + 4 * 8 + `TK_FE_FLAGS_W + 1;

  wire [STATE_W-1:0] state = {
    tower_known_o, tkr_x_o, tkr_y_o, cal_lo_o, cal_hi_o, fe_flags_o, locked_o
  };
  // Keep the previous counter values, history validity and the strobe spacing
  reg past_valid;
  integer since_stb;
  reg [CNT_W-1:0] crc_prev;
  reg [CNT_W-1:0] sync_prev;
  reg [CNT_W-1:0] seq_prev;
  reg [CNT_W-1:0] loss_prev;

  initial begin
    past_valid = 1'b0;
    since_stb  = 0;
  end

  always @(posedge clk) begin
    past_valid <= rst_n;
    since_stb  <= frame_stb_o ? 1 : since_stb + 1;
    crc_prev   <= crc_errors_o;
    sync_prev  <= sync_errors_o;
    seq_prev   <= seq_errors_o;
    loss_prev  <= lock_losses_o;
  end

  wire [CNT_W-1:0] crc_step = crc_errors_o - crc_prev;
  wire [CNT_W-1:0] sync_step = sync_errors_o - sync_prev;
  wire [CNT_W-1:0] seq_step = seq_errors_o - seq_prev;
  wire [CNT_W-1:0] loss_step = lock_losses_o - loss_prev;

  // Tower state changes only with a strobe
  a_state_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && (state != $past(
      state
  )) |-> frame_stb_o);

  // Unknown tower has zero primitives, and a known one needs lock
  a_unknown_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      !tower_known_o |-> (tkr_x_o == 8'h00 && tkr_y_o == 8'h00 && cal_lo_o == 8'h00 && cal_hi_o == 8'h00));
  a_known_locked :
  assert property (@(posedge clk) disable iff (!rst_n) tower_known_o |-> locked_o);

  // Local reset and settle force the tower unknown
  a_settle_unknown :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && ($past(
      settle_i
  ) || $past(
      local_rst_i
  )) |-> !tower_known_o);
  a_reset_clears :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && $past(
      local_rst_i
  ) |-> (!locked_o && lock_losses_o == {CNT_W{1'b0}} && crc_errors_o == {CNT_W{1'b0}}));

  // Slot updates in lock come exactly one frame period apart
  a_stb_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && frame_stb_o && $past(
      locked_o
  ) && !$past(
      local_rst_i
  ) |-> since_stb == `TK_FRAME_LEN);
  a_slot_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) locked_o && !frame_stb_o |-> since_stb < `TK_FRAME_LEN);

  // Counters step by one at a slot update, one error kind at a time
  a_counter_step :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) |-> (crc_step <= 1 && sync_step <= 1 && seq_step <= 1 && loss_step <= 1));
  a_counter_strobed :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) && (crc_step != 0 || sync_step != 0 || seq_step != 0 || loss_step != 0) |-> frame_stb_o);
  a_one_error_kind :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) |-> $onehot0(
      {crc_step[0], sync_step[0], seq_step[0]}
  ));

  // Every loss of lock outside a local reset is counted
  a_loss_counted :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) && $past(
      locked_o
  ) && !locked_o |-> loss_step == 1);

  // Discard count lives only in lock
  a_bad_in_lock :
  assert property (@(posedge clk) disable iff (!rst_n) !locked_o |-> bad_reg == 2'd0);

  // Slot counter runs freely and the heartbeat follows its wrap
  a_slot_runs :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) |-> slot_reg == $past(
      slot_reg
  ) + 3'd1);
  a_heartbeat :
  assert property (@(posedge clk) disable iff (!rst_n) past_valid && !$past(
      local_rst_i
  ) |-> heartbeat_o == ($past(
      slot_reg
  ) == 3'd7));

endmodule

bind tk_link_rx tk_link_rx_chk u_link_rx_chk (.*);
