// Trigger window

`include "tk_defs.vh"

module tk_trig_window (
    input                           clk,
    input                           rst_n,
    input                           local_rst_i,
    input                           open_rise_i,
    input  [`TK_SUM_UNKNOWN_VETO:0] cond_i,
    input                           flywheel_i,
    input                           unknown_i,
    input                           inhibit_i,
    input  [    `TK_TIMEBASE_W-1:0] timebase_i,
    input  [         `TK_WIN_W-1:0] cfg_window_i,
    output                          evt_valid_o,
    output [    `TK_TIMEBASE_W-1:0] evt_t0_o,
    output [      `TK_FE_SUM_W-1:0] evt_summary_o,
    output                          window_busy_o,
    output                          state_legal_o,
    output                          tmr_mismatch_o
);

  localparam CNT_W = `TK_WIN_W - 1;

  // Clamp the window length to 1 to 32 cycles
  wire [`TK_WIN_W-1:0] window_len = (cfg_window_i == {`TK_WIN_W{1'b0}}) ? {{(`TK_WIN_W - 1) {1'b0}}, 1'b1} :
      (cfg_window_i > `TK_WIN_MAX) ? `TK_WIN_MAX : cfg_window_i;
  wire [`TK_WIN_W-1:0] window_last = window_len - 1'b1;
  wire window_single = (window_last == {`TK_WIN_W{1'b0}});

  // Window control: the count of cycles left and the re-arm flag, triplicated. The re-arm
  // cycle always has a zero count, and any other pairing is held until a reset clears it.
  wire [CNT_W:0] control;
  wire rearm = control[CNT_W];
  wire [CNT_W-1:0] left = control[CNT_W-1:0];
  wire legal = ~rearm | (left == {CNT_W{1'b0}});

  // Open on an enabled rise while idle and not inhibited
  wire in_window = legal & (left != {CNT_W{1'b0}});
  wire open_now = legal & open_rise_i & ~in_window & ~rearm & ~inhibit_i;
  wire active = open_now | in_window;

  // Count the rest of the window and mark the re-arm cycle
  reg [CNT_W:0] control_next;

  always @* begin
    control_next = control;
    if (!legal) begin
      if (local_rst_i) begin
        control_next = {(CNT_W + 1) {1'b0}};
      end
    end else begin
      if (open_now) begin
        control_next[CNT_W-1:0] = window_last[CNT_W-1:0];
      end else if (in_window) begin
        control_next[CNT_W-1:0] = left - 1'b1;
      end
      control_next[CNT_W] = (open_now & window_single) |
          (in_window & (left == {{(CNT_W - 1) {1'b0}}, 1'b1}));
    end
  end

  wire control_mismatch;

  tk_tmr_reg #(
      .WIDTH(CNT_W + 1)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (control_next),
      .q_o       (control),
      .mismatch_o(control_mismatch)
  );

  // Gather the summary of this cycle
  reg [`TK_FE_SUM_W-1:0] cycle_summary;

  always @* begin
    cycle_summary = {`TK_FE_SUM_W{1'b0}};
    cycle_summary[`TK_SUM_UNKNOWN_VETO:0] = cond_i;
    cycle_summary[`TK_SUM_FLYWHEEL] = flywheel_i;
    if (unknown_i) begin
      cycle_summary[`TK_SUM_TRACK_CLEAR]   = 1'b0;
      cycle_summary[`TK_SUM_UNKNOWN_TOWER] = 1'b1;
      cycle_summary[`TK_SUM_UNKNOWN_VETO]  = 1'b1;
    end
  end

  // Stamp t0 on opening, triplicated because the decision cycle follows it
  wire t0_mismatch;

  tk_tmr_reg #(
      .WIDTH(`TK_TIMEBASE_W)
  ) u_t0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (open_now),
      .d_i       (timebase_i),
      .q_o       (evt_t0_o),
      .mismatch_o(t0_mismatch)
  );

  // Accumulate the summary over the window, triplicated because the class follows it
  wire [`TK_FE_SUM_W-1:0] summary_next = open_now ? cycle_summary : evt_summary_o | cycle_summary;
  wire summary_mismatch;

  tk_tmr_reg #(
      .WIDTH(`TK_FE_SUM_W)
  ) u_summary (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (active),
      .d_i       (summary_next),
      .q_o       (evt_summary_o),
      .mismatch_o(summary_mismatch)
  );

  assign evt_valid_o = rearm & legal;
  assign window_busy_o = active | evt_valid_o;
  assign state_legal_o = legal;

  assign tmr_mismatch_o = control_mismatch | t0_mismatch | summary_mismatch;

endmodule
