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
  localparam PREFIX_W = HIGH_W - 1;
  localparam LEVELS = (PREFIX_W > 1) ? $clog2(PREFIX_W) : 1;

  generate
    if (HIGH_W < 2) begin : g_bad_width
      $error("tk_counters_count needs WIDTH of at least INC_W + 2");
    end
  endgenerate

  // Add the increment into the low bits
  wire [INC_W:0] low_sum = {1'b0, count_o[INC_W-1:0]} + {1'b0, inc_i};
  wire carry = low_sum[INC_W];

  // Precompute high + 1 from the register alone with a prefix AND, so the
  // late increment only selects between two ready values
  wire [HIGH_W-1:0] high = count_o[WIDTH-1:INC_W];
  wire [(LEVELS+1)*PREFIX_W-1:0] prefix;
  wire [PREFIX_W-1:0] all_ones;
  // Keep the incremented word as a net. Without it synthesis folds the late
  // carry back into the prefix and builds a ripple chain behind the decision.
  (* keep *)
  wire [HIGH_W-1:0] high_plus_one;

  assign prefix[PREFIX_W-1:0] = high[PREFIX_W-1:0];

  genvar level;
  genvar i;

  generate
    for (level = 1; level <= LEVELS; level = level + 1) begin : g_level
      for (i = 0; i < PREFIX_W; i = i + 1) begin : g_bit
        if (i >= (1 << (level - 1))) begin : g_join
          assign prefix[level*PREFIX_W+i] =
              prefix[(level-1)*PREFIX_W+i] & prefix[(level-1)*PREFIX_W+i-(1<<(level-1))];
        end else begin : g_pass
          assign prefix[level*PREFIX_W+i] = prefix[(level-1)*PREFIX_W+i];
        end
      end
    end
  endgenerate

  assign all_ones = prefix[LEVELS*PREFIX_W+:PREFIX_W];
  assign high_plus_one = high ^ {all_ones, 1'b1};

  tk_tmr_reg #(
      .WIDTH(WIDTH)
  ) u_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({carry ? high_plus_one : high, low_sum[INC_W-1:0]}),
      .q_o       (count_o),
      .mismatch_o(mismatch_o)
  );

endmodule
