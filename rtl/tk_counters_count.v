// Tiaki-TRG triplicated wrapping counter

module tk_counters_count #(
    parameter WIDTH = 32,
    parameter INC_W = 1
) (
    input clk,
    input rst_n,
    input [INC_W-1:0] inc_i,
    output [WIDTH-1:0] count_o,
    output mismatch_o
);

  localparam HIGH_W = WIDTH - INC_W;
  localparam CHUNK_W = 8;
  localparam CHUNKS = (HIGH_W + CHUNK_W - 1) / CHUNK_W;
  localparam PAD_W = CHUNKS * CHUNK_W - HIGH_W;

  generate
    if (CHUNKS < 2 || PAD_W < 1) begin : g_bad_width
      $error("tk_counters_count needs WIDTH - INC_W from 9 to 8 * n - 1");
    end
  endgenerate

  // Add the increment into the low bits
  wire [INC_W:0] low_sum = {1'b0, count_o[INC_W-1:0]} + {1'b0, inc_i};
  wire carry = low_sum[INC_W];

  // Step the high bits in chunks of eight. Each chunk flags all ones and
  // precomputes its own increment from the register, so the late carry only
  // gates a short AND of chunk flags and a select. The nets are kept because
  // synthesis otherwise folds them back into one ripple chain behind the carry.
  wire [CHUNKS*CHUNK_W-1:0] high = {{PAD_W{1'b0}}, count_o[WIDTH-1:INC_W]};
  (* keep *)
  wire [CHUNKS-2:0] chunk_full;
  (* keep *)
  wire [CHUNKS*CHUNK_W-1:0] chunk_plus_one;
  wire [CHUNKS-1:0] chunk_step;
  wire [CHUNKS*CHUNK_W-1:0] high_next;

  genvar j;

  generate
    for (j = 0; j < CHUNKS; j = j + 1) begin : g_chunk
      if (j < CHUNKS - 1) begin : g_full
        assign chunk_full[j] = &high[j*CHUNK_W+:CHUNK_W];
      end
      assign chunk_plus_one[j*CHUNK_W+:CHUNK_W] = high[j*CHUNK_W+:CHUNK_W] + 1'b1;
      if (j == 0) begin : g_first
        assign chunk_step[j] = carry;
      end else begin : g_next
        assign chunk_step[j] = carry & (&chunk_full[j-1:0]);
      end
      assign high_next[j*CHUNK_W+:CHUNK_W] =
          chunk_step[j] ? chunk_plus_one[j*CHUNK_W+:CHUNK_W] : high[j*CHUNK_W+:CHUNK_W];
    end
  endgenerate

  wire unused_pad = ^high_next[CHUNKS*CHUNK_W-1:HIGH_W];

  tk_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({high_next[HIGH_W-1:0], low_sum[INC_W-1:0]}),
      .q_o       (count_o),
      .mismatch_o(mismatch_o)
  );

endmodule
