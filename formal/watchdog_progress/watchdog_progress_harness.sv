// Watchdog resets a silent unit

`include "tk_defs.vh"

module watchdog_progress_harness (
    input clk,
    input heartbeat,
    input [`TK_WD_TIMEOUT_W-1:0] timeout
);

  localparam TW = `TK_WD_TIMEOUT_W;
  localparam QUIET_W = TW + 1;
  localparam SINCE_W = 8;
  localparam [SINCE_W-1:0] RESET_CYCLES = `TK_LOCAL_RST_CYCLES;
  localparam [SINCE_W-1:0] SETTLE_END = `TK_LOCAL_RST_CYCLES + `TK_SETTLE;
  localparam [SINCE_W-1:0] SINCE_MAX = {SINCE_W{1'b1}};
  localparam [1:0] MODE_RUN = 2'd0;
  localparam [1:0] MODE_RESET = 2'd1;
  localparam [1:0] MODE_SETTLE = 2'd2;

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire rst_n = !first_reg;

  // Hold the timeout. A timeout of 0 acts as 1, so it is left out.
  reg [TW-1:0] timeout_reg;

  always @(posedge clk) begin
    timeout_reg <= timeout;
  end

  always @(*) begin
    assume (timeout != 0);
    if (!first_reg) assume (timeout == timeout_reg);
  end

  wire timeout_pulse;
  wire unit_rst;
  wire unit_settle;
  wire mismatch;

  tk_fault_watch u_dut (
      .clk          (clk),
      .rst_n        (rst_n),
      .heartbeat_i  (heartbeat),
      .cfg_timeout_i(timeout),
      .timeout_o    (timeout_pulse),
      .unit_rst_o   (unit_rst),
      .unit_settle_o(unit_settle),
      .mismatch_o   (mismatch)
  );

  // Count cycles since the last beat or the last settle cycle. The reset cycle counts as a beat.
  reg  [QUIET_W-1:0] quiet_reg;
  wire [QUIET_W-1:0] limit = {1'b0, timeout} + 1'b1;

  always @(posedge clk) begin
    if (!rst_n || heartbeat || unit_settle) quiet_reg <= 1;
    else if (quiet_reg != {QUIET_W{1'b1}}) quiet_reg <= quiet_reg + 1'b1;
  end

  // Count cycles since the local reset began
  reg rst_last_reg;
  reg rst_seen_reg;
  reg [SINCE_W-1:0] since_reg;
  wire rst_rise = unit_rst && !rst_last_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      rst_last_reg <= 1'b0;
      rst_seen_reg <= 1'b0;
      since_reg <= 0;
    end else begin
      rst_last_reg <= unit_rst;
      if (rst_rise) begin
        rst_seen_reg <= 1'b1;
        since_reg <= 1;
      end else if (since_reg != SINCE_MAX) begin
        since_reg <= since_reg + 1'b1;
      end
    end
  end

  wire in_episode = rst_seen_reg && since_reg < SETTLE_END;

  // Start the local reset exactly T + 1 cycles after the last beat, and never stay silent longer
  always @(posedge clk) begin
    if (rst_n) begin
      a_reset_on_time : assert (rst_rise == (quiet_reg == limit));
      a_progress : assert (quiet_reg <= limit);
    end
  end

  // Hold the reset 16 cycles and the settle time 144 cycles from the first reset cycle
  always @(posedge clk) begin
    if (rst_n) begin
      a_reset_length :
      assert (unit_rst == (rst_rise || (rst_seen_reg && since_reg < RESET_CYCLES)));
      a_settle_length : assert (unit_settle == (rst_rise || in_episode));
      a_rst_in_settle : assert (!unit_rst || unit_settle);
    end
  end

  // Tie the watch state to the harness counters, which makes the proof inductive
  wire [1:0] mode = u_dut.mode;
  wire [TW-1:0] count = u_dut.count;

  always @(posedge clk) begin
    if (rst_n) begin
      a_mode_legal : assert (mode != 2'd3);
      a_run_count : assert (mode != MODE_RUN || count == quiet_reg[TW-1:0]);
      a_quiet_floor : assert (quiet_reg != 0);
      a_run_quiet : assert (mode != MODE_RUN || quiet_reg <= {1'b0, timeout});
      a_run_after : assert (mode != MODE_RUN || !in_episode);
      a_reset_count :
      assert (mode != MODE_RESET || (rst_rise ? count == 0 :
          rst_seen_reg && since_reg < RESET_CYCLES && count == since_reg));
      a_settle_count :
      assert (mode != MODE_SETTLE || (in_episode && since_reg >= RESET_CYCLES &&
          count == since_reg - RESET_CYCLES));
      a_last_reset :
      assert (rst_last_reg == ((mode == MODE_RESET && !rst_rise) ||
          (mode == MODE_SETTLE && count == 0)));
    end
  end

  wire unused_outputs = ^{timeout_pulse, mismatch};

endmodule
