// Watchdog of one unit

`include "tk_defs.vh"

module tk_fault_watch (
    input clk,
    input rst_n,

    input heartbeat_i,
    input [`TK_WD_TIMEOUT_W-1:0] cfg_timeout_i,

    output timeout_o,
    output unit_rst_o,
    output unit_settle_o,
    output mismatch_o
);

  localparam CNT_W = `TK_WD_TIMEOUT_W;
  localparam STATE_W = 3 + CNT_W;

  // Watch states
  localparam [1:0] ST_RUN = 2'd0;
  localparam [1:0] ST_RESET = 2'd1;
  localparam [1:0] ST_SETTLE = 2'd2;

  localparam [CNT_W-1:0] RESET_LAST = `TK_LOCAL_RST_CYCLES - 1;
  localparam [CNT_W-1:0] SETTLE_LAST = `TK_SETTLE - 1;

  // Silent cycles plus two while running, so the timer compares with the timeout a cycle ahead
  localparam [CNT_W-1:0] RUN_FIRST = 2;

  localparam [STATE_W-1:0] STATE_RESET = {ST_RUN, 1'b0, RUN_FIRST};

  // Return a >= b through a log-depth tree
  function automatic at_least(input [CNT_W-1:0] a, input [CNT_W-1:0] b);
    reg [CNT_W-1:0] greater;
    reg [CNT_W-1:0] equal;
    integer step;
    integer i;
    begin
      greater = a & ~b;
      equal   = ~(a ^ b);
      for (step = 1; step < CNT_W; step = step * 2) begin
        for (i = 0; i + step < CNT_W; i = i + 2 * step) begin
          greater[i] = greater[i+step] | (equal[i+step] & greater[i]);
          equal[i]   = equal[i+step] & equal[i];
        end
      end
      at_least = greater[0] | equal[0];
    end
  endfunction

  // Add one through a log-depth carry
  function automatic [CNT_W-1:0] plus_one(input [CNT_W-1:0] a);
    reg [CNT_W-1:0] ones;
    integer step;
    integer i;
    begin
      ones = a;
      for (step = 1; step < CNT_W; step = step * 2) begin
        for (i = CNT_W - 1; i >= step; i = i - 1) begin
          ones[i] = ones[i] & ones[i-step];
        end
      end
      plus_one = a ^ {ones[CNT_W-2:0], 1'b1};
    end
  endfunction

  // Mode, expiry flag and one counter for silence, reset length and settle length
  wire [STATE_W-1:0] state_q;
  wire [1:0] mode = state_q[CNT_W+1+:2];
  wire expired = state_q[CNT_W];
  wire [CNT_W-1:0] count = state_q[0+:CNT_W];
  wire [CNT_W-1:0] count_inc = plus_one(count);

  // Time out a timeout of 0 or 1 at once, any other from the flag set a cycle earlier.
  // The zero test is kept as a tree of nibbles, because synthesis otherwise chains it
  // ahead of the reset counts of the fault manager.
  (* keep *)
  wire [3:0] timeout_high_zero;

  assign timeout_high_zero[0] = cfg_timeout_i[3:1] == 3'd0;
  assign timeout_high_zero[1] = cfg_timeout_i[7:4] == 4'd0;
  assign timeout_high_zero[2] = cfg_timeout_i[11:8] == 4'd0;
  assign timeout_high_zero[3] = cfg_timeout_i[CNT_W-1:12] == {(CNT_W - 12) {1'b0}};

  wire timeout_small = &timeout_high_zero;
  wire timeout = (mode == ST_RUN) && !heartbeat_i && (expired || timeout_small);

  reg [1:0] mode_next;
  reg expired_next;
  reg [CNT_W-1:0] count_next;

  always @* begin
    mode_next = mode;
    expired_next = 1'b0;
    count_next = count_inc;
    case (mode)
      ST_RUN: begin
        if (heartbeat_i) begin
          count_next = RUN_FIRST;
        end else if (timeout) begin
          mode_next  = ST_RESET;
          count_next = {CNT_W{1'b0}};
        end else begin
          expired_next = at_least(count, cfg_timeout_i);
        end
      end
      ST_RESET: begin
        if (count == RESET_LAST) begin
          mode_next  = ST_SETTLE;
          count_next = {CNT_W{1'b0}};
        end
      end
      ST_SETTLE: begin
        if (count == SETTLE_LAST) begin
          mode_next  = ST_RUN;
          count_next = RUN_FIRST;
        end
      end
      default: begin
        mode_next  = ST_RUN;
        count_next = RUN_FIRST;
      end
    endcase
  end

  tk_tmr_reg #(
      .WIDTH      (STATE_W),
      .RESET_VALUE(STATE_RESET)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({mode_next, expired_next, count_next}),
      .q_o       (state_q),
      .mismatch_o(mismatch_o)
  );

  assign timeout_o = timeout;
  assign unit_rst_o = mode == ST_RESET;
  assign unit_settle_o = (mode == ST_RESET) || (mode == ST_SETTLE);

endmodule
