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
  localparam STATE_W = 2 + CNT_W;

  // Watch states
  localparam [1:0] ST_RUN = 2'd0;
  localparam [1:0] ST_RESET = 2'd1;
  localparam [1:0] ST_SETTLE = 2'd2;

  localparam [CNT_W-1:0] RESET_LAST = `TK_LOCAL_RST_CYCLES - 1;
  localparam [CNT_W-1:0] SETTLE_LAST = `TK_SETTLE - 1;

  // Silent cycles while running, the present one included
  localparam [CNT_W-1:0] RUN_FIRST = 1;

  localparam [STATE_W-1:0] STATE_RESET = {ST_RUN, RUN_FIRST};

  // Mode and one counter for silence, reset length and settle length
  wire [STATE_W-1:0] state_q;
  wire [1:0] mode = state_q[CNT_W+:2];
  wire [CNT_W-1:0] count = state_q[0+:CNT_W];
  wire [CNT_W-1:0] count_inc = count + 1'b1;

  // Time out when the silent count reaches the timeout held in this cycle. The count
  // starts at 1, so a timeout of 0 acts as 1, and it never wraps, because every
  // timeout is reached by 65535.
  wire timeout = (mode == ST_RUN) && !heartbeat_i && (count >= cfg_timeout_i);

  reg [1:0] mode_next;
  reg [CNT_W-1:0] count_next;

  always @* begin
    mode_next  = mode;
    count_next = count_inc;
    case (mode)
      ST_RUN: begin
        if (heartbeat_i) begin
          count_next = RUN_FIRST;
        end else if (timeout) begin
          mode_next  = ST_RESET;
          count_next = {CNT_W{1'b0}};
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
      .d_i       ({mode_next, count_next}),
      .q_o       (state_q),
      .mismatch_o(mismatch_o)
  );

  assign timeout_o = timeout;
  assign unit_rst_o = mode == ST_RESET;
  assign unit_settle_o = (mode == ST_RESET) || (mode == ST_SETTLE);

endmodule
