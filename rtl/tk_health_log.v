// Mask log of the health monitor

`include "tk_defs.vh"

module tk_health_log #(
    parameter WIDTH = 60
) (
    input clk,
    input rst_n,

    input push_i,
    input load_i,
    input [WIDTH-1:0] entry_i,

    input pop_i,
    output valid_o,
    output [WIDTH-1:0] head_o,
    output [5:0] level_o,
    output [`TK_SMALL_CNT_W-1:0] overflow_o,
    output uncorr_o,
    output scrubbed_o,
    output mismatch_o
);

  localparam LOG_W = WIDTH;
  localparam LOG_DEPTH = `TK_MASKLOG_DEPTH;
  localparam LEVEL_W = $clog2(LOG_DEPTH + 1);
  localparam CNT_W = `TK_SMALL_CNT_W;

  // Entry and push flag, triplicated
  wire [LOG_W:0] entry_q;
  wire [LOG_W-1:0] log_entry_reg = entry_q[0+:LOG_W];
  wire log_push_reg = entry_q[LOG_W];
  wire entry_mismatch;

  tk_tmr_reg #(
      .WIDTH(LOG_W + 1)
  ) u_entry (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({push_i, load_i ? entry_i : log_entry_reg}),
      .q_o       (entry_q),
      .mismatch_o(entry_mismatch)
  );

  // The log and its dropped count are reset only by the global reset
  wire log_full;
  wire log_empty;
  wire [LEVEL_W-1:0] log_level;
  /* verilator lint_off UNUSEDSIGNAL */  // corrected entries are not counted
  wire log_corrected;
  /* verilator lint_on UNUSEDSIGNAL */
  wire log_uncorr;
  wire fifo_mismatch;
  wire log_pop = pop_i && !log_empty;
  wire log_drop = log_push_reg && log_full && !log_pop;

  tk_log_fifo #(
      .WIDTH(LOG_W),
      .DEPTH(LOG_DEPTH)
  ) u_log (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_i           (log_push_reg),
      .push_data_i      (log_entry_reg),
      .full_o           (log_full),
      .pop_i            (log_pop),
      .pop_data_o       (head_o),
      .pop_corrected_o  (log_corrected),
      .pop_uncorr_o     (log_uncorr),
      .empty_o          (log_empty),
      .level_o          (log_level),
      .scrub_corrected_o(scrubbed_o),
      .mismatch_o       (fifo_mismatch)
  );

  // Count dropped entries, saturating. The count plus one is held in a triplet of its own,
  // stepped by one or two with the count, so the carry chain stays off the late pop.
  localparam [CNT_W-1:0] CNT_MAX = {CNT_W{1'b1}};

  wire [CNT_W-1:0] log_overflow;
  wire [CNT_W-1:0] overflow_inc;
  wire overflow_mismatch;
  wire overflow_inc_mismatch;
  wire overflow_step = log_drop && (log_overflow != CNT_MAX);
  wire [CNT_W:0] overflow_plus_one = {1'b0, log_overflow} + {{CNT_W{1'b0}}, 1'b1};
  wire [CNT_W:0] overflow_plus_two = {1'b0, log_overflow} + {{(CNT_W - 1) {1'b0}}, 2'd2};
  wire [CNT_W-1:0] overflow_inc_one =
      overflow_plus_one[CNT_W] ? CNT_MAX : overflow_plus_one[CNT_W-1:0];
  wire [CNT_W-1:0] overflow_inc_two =
      overflow_plus_two[CNT_W] ? CNT_MAX : overflow_plus_two[CNT_W-1:0];

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_overflow (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (overflow_step),
      .d_i       (overflow_inc),
      .q_o       (log_overflow),
      .mismatch_o(overflow_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH      (CNT_W),
      .RESET_VALUE({{(CNT_W - 1) {1'b0}}, 1'b1})
  ) u_overflow_inc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (overflow_step ? overflow_inc_two : overflow_inc_one),
      .q_o       (overflow_inc),
      .mismatch_o(overflow_inc_mismatch)
  );

  assign valid_o = !log_empty;
  assign level_o = log_level;
  assign overflow_o = log_overflow;
  assign uncorr_o = log_uncorr;
  assign mismatch_o = entry_mismatch || fifo_mismatch || overflow_mismatch || overflow_inc_mismatch;

endmodule
