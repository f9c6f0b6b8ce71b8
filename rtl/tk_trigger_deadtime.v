// Tiaki-TRG deadtime and busy

`include "tk_defs.vh"

module tk_trigger_deadtime (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,
    input out_settle_i,

    input busy_i,
    input commit_inhibit_i,
    input unit_inhibit_i,
    input msg_room_i,
    input accept_i,
    input [`TK_DEADTIME_W-1:0] cfg_deadtime_i,

    output event_dead_o,
    output cycle_dead_o,
    output legal_o,
    output mismatch_o
);

  localparam DT_W = `TK_DEADTIME_W;

  // Synchronize busy in three voted copies, so that one upset gives no false level. A busy
  // edge still takes two cycles, and near a clock edge it is seen one cycle early or late.
  wire busy_sync;

  tk_sync_vote #(
      .WIDTH(1)
  ) u_busy_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(busy_i),
      .sync_o (busy_sync)
  );

  // Accept deadtime counter and the length it was loaded with
  wire [DT_W-1:0] deadtime_count;
  wire [DT_W-1:0] deadtime_limit;
  wire count_legal;
  reg [DT_W-1:0] deadtime_next;
  reg [DT_W-1:0] limit_next;

  // A count above its load is held, not run down, so the unit stops beating
  // and its local reset clears it within the watchdog timeout.
  assign count_legal = deadtime_count <= deadtime_limit;

  always @(*) begin
    deadtime_next = deadtime_count;
    limit_next = deadtime_limit;
    if (local_rst_i) begin
      deadtime_next = {DT_W{1'b0}};
      limit_next = {DT_W{1'b0}};
    end else if (!count_legal) begin
      deadtime_next = deadtime_count;
    end else if (accept_i) begin
      deadtime_next = cfg_deadtime_i;
      limit_next = cfg_deadtime_i;
    end else if (deadtime_count != {DT_W{1'b0}}) begin
      deadtime_next = deadtime_count - 1'b1;
    end
  end

  // Register busy and the queue room for the dead cycle
  wire busy_dead;
  wire room_dead;
  wire control_mismatch;

  tk_tmr_reg #(
      .WIDTH(2 * DT_W + 2)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({limit_next, deadtime_next, busy_sync && !local_rst_i, !msg_room_i}),
      .q_o       ({deadtime_limit, deadtime_count, busy_dead, room_dead}),
      .mismatch_o(control_mismatch)
  );

  // Unit resets and settles of the trigger and output units kill the decision
  wire unit_dead;

  assign unit_dead = local_rst_i || settle_i || out_settle_i;

  // A decision registered now takes effect in the next cycle, so look one
  // cycle ahead. Take the next count's zero test from the branch terms rather
  // than from deadtime_next, which keeps the legality compare off the select
  // and the zero reduction. A local reset is already in unit_dead, and an
  // illegal count is above its load, so never zero.
  wire next_count_live;

  assign next_count_live = !count_legal ||
      (accept_i ? (cfg_deadtime_i != {DT_W{1'b0}}) : (deadtime_count[DT_W-1:1] != {(DT_W - 1) {1'b0}}));

  assign event_dead_o = busy_sync || next_count_live || !msg_room_i || unit_dead;

  wire cycle_dead = busy_dead || (deadtime_count != {DT_W{1'b0}}) || room_dead ||
      commit_inhibit_i || unit_inhibit_i || unit_dead;

  // Register the state of each cycle before it leaves the unit, so the
  // counters' increments start at a flop. The counters take it one cycle late.
  wire state_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_cycle_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (cycle_dead),
      .q_o       (cycle_dead_o),
      .mismatch_o(state_mismatch)
  );

  assign legal_o = count_legal;
  assign mismatch_o = control_mismatch | state_mismatch;

endmodule
