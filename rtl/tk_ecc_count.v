// Corrected memory error counts

`include "tk_defs.vh"

module tk_ecc_count (
    input clk,
    input rst_n,

    input       queue_i,
    input [2:0] rate_i,
    input       flight_i,
    input       fault_i,
    input       masklog_i,

    output [`TK_SMALL_CNT_W-1:0] queue_count_o,
    output [`TK_SMALL_CNT_W-1:0] rate_count_o,
    output [`TK_SMALL_CNT_W-1:0] flight_count_o,
    output [`TK_SMALL_CNT_W-1:0] fault_count_o,
    output [`TK_SMALL_CNT_W-1:0] masklog_count_o,
    output                       mismatch_o
);

  localparam CNT_W = `TK_SMALL_CNT_W;
  localparam PULSE_W = 7;

  // Register the pulses, which come late from the decoders
  wire [PULSE_W-1:0] seen;
  wire seen_mismatch;

  tk_tmr_reg #(
      .WIDTH(PULSE_W)
  ) u_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({masklog_i, fault_i, flight_i, rate_i, queue_i}),
      .q_o       (seen),
      .mismatch_o(seen_mismatch)
  );

  wire seen_queue = seen[0];
  wire [2:0] seen_rate = seen[1+:3];
  wire seen_flight = seen[4];
  wire seen_fault = seen[5];
  wire seen_masklog = seen[6];

  // Add up to three rate memory words of one visit
  wire [1:0] rate_inc = {1'b0, seen_rate[0]} + {1'b0, seen_rate[1]} + {1'b0, seen_rate[2]};

  // Count, wrapping
  wire [4:0] count_mismatch;

  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_queue (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (seen_queue),
      .count_o   (queue_count_o),
      .mismatch_o(count_mismatch[0])
  );

  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(2)
  ) u_rate (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (rate_inc),
      .count_o   (rate_count_o),
      .mismatch_o(count_mismatch[1])
  );

  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_flight (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (seen_flight),
      .count_o   (flight_count_o),
      .mismatch_o(count_mismatch[2])
  );

  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (seen_fault),
      .count_o   (fault_count_o),
      .mismatch_o(count_mismatch[3])
  );

  tk_counters_count #(
      .WIDTH(CNT_W),
      .INC_W(1)
  ) u_masklog (
      .clk       (clk),
      .rst_n     (rst_n),
      .inc_i     (seen_masklog),
      .count_o   (masklog_count_o),
      .mismatch_o(count_mismatch[4])
  );

  assign mismatch_o = seen_mismatch || (|count_mismatch);

endmodule
