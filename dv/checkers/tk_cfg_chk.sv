// Configuration unit checker

`include "tk_defs.vh"

module tk_cfg_chk (
    input clk,
    input rst_n,
    input local_rst_i,
    input s_apb_psel,
    input s_apb_penable,
    input s_apb_pready,
    input s_apb_pslverr,
    input [31:0] s_apb_prdata,
    input [`TK_N_UNITS-1:0] unit_rst_i,
    input window_busy_i,
    input events_in_flight_i,
    input commit_inhibit_o,
    input flush_o,
    input mask_apply_o,
    input heartbeat_o,
    input eng_sh_en,
    input apb_sh_en,
    input scrub_sh_en,
    input scrub_sh_we,
    input scrub_legal,
    input shadow_hold,
    input init_busy,
    input load,
    input [2:0] commit_state,
    input control_mismatch,
    input rate_rd_req_o,
    input rate_rd_ack_i,
    input [7:0] rate_rd_addr_o,
    input wt_req_o,
    input wt_write_o,
    input [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_o,
    input l1_wt_ack_i,
    input l2_wt_ack_i
);

  localparam [2:0] ST_INHIBIT = 3'd3;
  localparam [2:0] ST_DRAIN = 3'd4;
  localparam [2:0] ST_COPY = 3'd5;
  localparam HEARTBEAT_MAX = 64;

  // Check only after the first reset edge. Before it the registers hold their
  // power-up values, which the synchronous reset has not yet cleared.
  logic reset_seen = 1'b0;
  always @(posedge clk) if (!rst_n) reset_seen <= 1'b1;

  // Allow PREADY and a health or weight request for a transfer that the master
  // dropped before its end, up to its answer or the unit's reset. A master reset
  // by the pin rst_n drops PSEL two cycles before the synchronized reset reaches
  // the unit, which may answer the transfer in between.
  logic transfer_open_reg;
  logic transfer_cut_reg;
  wire  transfer_done = s_apb_psel && s_apb_penable && s_apb_pready;
  wire  transfer_cut = transfer_cut_reg || (transfer_open_reg && !s_apb_psel);

  always @(posedge clk) begin
    if (!rst_n || local_rst_i) begin
      transfer_open_reg <= 1'b0;
      transfer_cut_reg  <= 1'b0;
    end else begin
      transfer_open_reg <= s_apb_psel && !transfer_done;
      transfer_cut_reg  <= transfer_cut && !s_apb_pready;
    end
  end

  // APB response only in the access phase or for a cut transfer
  a_ready_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) s_apb_pready |-> (s_apb_psel && s_apb_penable) || transfer_cut)
  else $error("%m: PREADY outside an access phase");

  a_error_ready :
  assert property (@(posedge clk) reset_seen && s_apb_pslverr |-> s_apb_pready)
  else $error("%m: PSLVERR without PREADY");

  a_ready_reset :
  assert property (@(posedge clk) reset_seen && $past(!rst_n || local_rst_i) |-> !s_apb_pready)
  else $error("%m: PREADY while the unit is in reset");

  // Read data only with a response that carries it
  a_read_data_response :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !s_apb_pready || s_apb_pslverr |-> s_apb_prdata == 32'd0)
  else $error("%m: PRDATA not zero outside a response without error");

  a_ready_init :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) init_busy |-> !s_apb_pready)
  else $error("%m: PREADY during the shadow init");

  // One owner of the shadow port, and no host access while it is held
  a_shadow_owner :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) !(eng_sh_en && apb_sh_en))
  else $error("%m: engine and APB drive the shadow port together");

  a_scrub_free :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) scrub_sh_en |-> !eng_sh_en && !apb_sh_en && !init_busy)
  else $error("%m: scrubber used a shadow cycle that was not free");

  a_scrub_write_after_read :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || local_rst_i) scrub_sh_en && !scrub_sh_we |=> !scrub_sh_en ##1 !scrub_sh_en ##1 !scrub_sh_en)
  else $error("%m: scrubber accessed the shadow set with a read in flight");

  a_shadow_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) apb_sh_en |-> !shadow_hold && !init_busy)
  else $error("%m: APB shadow access while the shadow set is held");

  // Commit sequence order
  a_flush_single :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_o |=> !flush_o)
  else $error("%m: flush longer than one cycle");

  a_flush_inhibit :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) flush_o |-> commit_inhibit_o)
  else $error("%m: flush outside the inhibit");

  a_load_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) load |-> commit_inhibit_o && !flush_o)
  else $error("%m: active set loaded outside the copy step");

  a_apply_copy :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) mask_apply_o |-> commit_state == ST_COPY)
  else $error("%m: mask_apply_o outside the copy step");

  a_drain_start :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_state == ST_DRAIN && $past(
      commit_state
  ) == ST_INHIBIT |-> $past(
      commit_inhibit_o
  ) && $past(
      commit_inhibit_o, 2
  ))
  else $error("%m: drain started before two cycles of inhibit");

  a_copy_drained :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) commit_state == ST_COPY && $past(
      commit_state
  ) == ST_DRAIN |-> $past(
      !window_busy_i && !events_in_flight_i
  ))
  else $error("%m: copy started with a window open or an event in flight");

  a_settle :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) $fell(
      commit_inhibit_o
  ) |-> $past(
      flush_o, 129
  ))
  else $error("%m: inhibit not released 129 cycles after the flush");

  // Refresh clears a single upset in one cycle
  a_control_refresh :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) control_mismatch |=> !control_mismatch)
  else $error("%m: commit state triplet stayed split");

  // Request and acknowledge handshakes
  a_rate_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || local_rst_i)
      rate_rd_req_o && !rate_rd_ack_i && !unit_rst_i[`TK_UNIT_HEALTH] |=>
      rate_rd_req_o && $stable(
      rate_rd_addr_o
  ))
  else $error("%m: rate read request dropped before its acknowledge");

  a_weight_hold :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || local_rst_i)
      wt_req_o && !l1_wt_ack_i && !l2_wt_ack_i && !unit_rst_i[`TK_UNIT_L1] &&
      !unit_rst_i[`TK_UNIT_L2] |=> wt_req_o && $stable(
      wt_addr_o
  ) && $stable(
      wt_write_o
  ))
  else $error("%m: weight request dropped before its acknowledge");

  // Health and weight requests start only in the access phase of a transfer or for a cut one
  a_request_access :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || local_rst_i) $rose(
      rate_rd_req_o
  ) || $rose(
      wt_req_o
  ) |-> (s_apb_psel && s_apb_penable) || transfer_cut)
  else $error("%m: health or weight request outside an APB access");

  // Heartbeat, missing only while a stuck scrubber waits for its local reset
  integer since_beat;

  always @(posedge clk) begin
    if (!rst_n || local_rst_i || heartbeat_o) since_beat <= 0;
    else since_beat <= since_beat + 1;
  end

  a_heartbeat :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen || local_rst_i || !scrub_legal) since_beat < HEARTBEAT_MAX)
  else $error("%m: no heartbeat for %0d cycles", HEARTBEAT_MAX);

  wire unused_ok = &{1'b0, wt_write_o, unit_rst_i};

endmodule

bind tk_cfg tk_cfg_chk u_tk_cfg_chk (
    .clk               (clk),
    .rst_n             (rst_n),
    .local_rst_i       (local_rst_i),
    .s_apb_psel        (s_apb_psel),
    .s_apb_penable     (s_apb_penable),
    .s_apb_pready      (s_apb_pready),
    .s_apb_pslverr     (s_apb_pslverr),
    .s_apb_prdata      (s_apb_prdata),
    .unit_rst_i        (unit_rst_i),
    .window_busy_i     (window_busy_i),
    .events_in_flight_i(events_in_flight_i),
    .commit_inhibit_o  (commit_inhibit_o),
    .flush_o           (flush_o),
    .mask_apply_o      (mask_apply_o),
    .heartbeat_o       (heartbeat_o),
    .eng_sh_en         (eng_sh_en),
    .apb_sh_en         (apb_sh_en),
    .scrub_sh_en       (scrub_sh_en),
    .scrub_sh_we       (scrub_sh_we),
    .scrub_legal       (scrub_legal),
    .shadow_hold       (shadow_hold),
    .init_busy         (init_busy),
    .load              (load),
    .commit_state      (u_commit.state_q),
    .control_mismatch  (u_commit.unused_mismatch_control),
    .rate_rd_req_o     (rate_rd_req_o),
    .rate_rd_ack_i     (rate_rd_ack_i),
    .rate_rd_addr_o    (rate_rd_addr_o),
    .wt_req_o          (wt_req_o),
    .wt_write_o        (wt_write_o),
    .wt_addr_o         (wt_addr_o),
    .l1_wt_ack_i       (l1_wt_ack_i),
    .l2_wt_ack_i       (l2_wt_ack_i)
);
