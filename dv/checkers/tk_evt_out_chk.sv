// Tiaki-TRG event output checker

`include "tk_defs.vh"

module tk_evt_out_chk (
    input clk,
    input rst_n,
    input local_rst_i,
    input acc_stb_i,
    input m_axis_tvalid,
    input m_axis_tready,
    input [31:0] m_axis_tdata,
    input m_axis_tlast,
    input [2:0] occupancy,
    input message_done,
    input msg_room_o,
    input out_complete,
    input [2:0] word_index
);

  // Stream stays stable until its handshake
  a_valid_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> m_axis_tvalid);
  a_data_held :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && !m_axis_tready |=> $stable(
      m_axis_tdata
  ) && $stable(
      m_axis_tlast
  ));

  // No new word starts while the unit is in local reset
  a_quiet_in_reset :
  assert property (@(posedge clk) disable iff (!rst_n) local_rst_i && !m_axis_tvalid |=> !m_axis_tvalid);

  // Queue never overflows, and an accept only comes with room
  a_occupancy_range :
  assert property (@(posedge clk) disable iff (!rst_n) occupancy <= `TK_MSG_SLOTS);
  a_accept_has_room :
  assert property (@(posedge clk) disable iff (!rst_n) acc_stb_i |-> $past(msg_room_o));
  a_done_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) message_done |-> occupancy != 3'd0);

  // The slot frees only on a complete message, after its CRC word
  a_complete_last :
  assert property (@(posedge clk) disable iff (!rst_n) m_axis_tvalid && out_complete |-> m_axis_tlast);
  a_complete_index :
  assert property (@(posedge clk) disable iff (!rst_n || local_rst_i)
      m_axis_tvalid && out_complete |-> word_index == 3'd0);

endmodule

bind tk_evt_out tk_evt_out_chk u_tk_evt_out_chk (
    .clk          (clk),
    .rst_n        (rst_n),
    .local_rst_i  (local_rst_i),
    .acc_stb_i    (acc_stb_i),
    .m_axis_tvalid(m_axis_tvalid),
    .m_axis_tready(m_axis_tready),
    .m_axis_tdata (m_axis_tdata),
    .m_axis_tlast (m_axis_tlast),
    .occupancy    (occupancy),
    .message_done (message_done),
    .msg_room_o   (msg_room_o),
    .out_complete (out_complete),
    .word_index   (word_index)
);
