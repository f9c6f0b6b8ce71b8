// Health state of one readout

module tk_health_ro (
    input clk,
    input rst_n,
    input local_rst_i,

    input pulse_i,
    input level_i,
    input level_hold_i,
    input visit_i,
    input update_i,
    input hot_i,
    input dead_i,
    input stuck_i,

    output [7:0] pre_count_o,
    output all_high_o,
    output hot_o,
    output dead_o,
    output stuck_o,
    output mismatch_o
);

  localparam PRE_W = 8;
  localparam STATE_W = PRE_W + 5;
  localparam [PRE_W-1:0] PRE_MAX = {PRE_W{1'b1}};

  // The level tracker and the last level start high, so the first visit after a local
  // reset sees every cycle since the reset; the first visit after the global reset
  // ignores it.
  localparam [STATE_W-1:0] STATE_RESET = {1'b1, 3'b000, 1'b1, {PRE_W{1'b0}}};

  wire [STATE_W-1:0] state_q;
  wire [PRE_W-1:0] pre_count = state_q[0+:PRE_W];
  wire all_high = state_q[PRE_W];
  wire hot = state_q[PRE_W+1];
  wire dead = state_q[PRE_W+2];
  wire stuck = state_q[PRE_W+3];
  wire last_level = state_q[PRE_W+4];

  // Take a cycle as low only when the level was low in the cycle before as well, so a
  // one-cycle low from a synchronizer upset does not restart the high time. Hold the level
  // high while the conditioner resets and settles, because its reset clears the synchronizers.
  wire level_seen = level_i | level_hold_i;
  wire level_high = level_seen | last_level;

  // Fold pulses between visits, the visit cycle's pulse starts the next sweep
  wire [PRE_W-1:0] pre_inc = (pre_count == PRE_MAX) ? PRE_MAX : pre_count + 8'd1;
  reg [PRE_W-1:0] pre_next;
  reg all_high_next;

  always @* begin
    if (local_rst_i) begin
      pre_next = {PRE_W{1'b0}};
      all_high_next = 1'b1;
    end else if (visit_i) begin
      pre_next = {{(PRE_W - 1) {1'b0}}, pulse_i};
      all_high_next = level_high;
    end else begin
      pre_next = pulse_i ? pre_inc : pre_count;
      all_high_next = all_high && level_high;
    end
  end

  // Flags change only at a visit's classification
  wire hot_next = update_i ? hot_i : hot;
  wire dead_next = update_i ? dead_i : dead;
  wire stuck_next = update_i ? stuck_i : stuck;
  wire level_next = level_seen | local_rst_i;

  tk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(STATE_RESET)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({level_next, stuck_next, dead_next, hot_next, all_high_next, pre_next}),
      .q_o       (state_q),
      .mismatch_o(mismatch_o)
  );

  assign pre_count_o = pre_count;
  assign all_high_o = all_high;
  assign hot_o = hot;
  assign dead_o = dead;
  assign stuck_o = stuck;

endmodule
