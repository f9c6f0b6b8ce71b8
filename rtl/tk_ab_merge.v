// Tile A/B merge

`include "tk_defs.vh"

module tk_ab_merge (
    input                     clk,
    input                     rst_n,
    input                     local_rst_i,
    input                     flush_i,
    input                     pulse_a_i,
    input                     pulse_b_i,
    input                     mask_a_i,
    input                     mask_b_i,
    input  [`TK_AB_WIN_W-1:0] window_i,
    input                     merge_or_i,
    output                    hit_o,
    output                    unavail_o
);

  localparam WIN_W = `TK_AB_WIN_W;
  localparam [WIN_W-1:0] WIN_ZERO = {WIN_W{1'b0}};

  reg [WIN_W-1:0] win_a_reg;
  reg [WIN_W-1:0] win_b_reg;
  reg hit_reg;
  reg unavail_reg;

  // Drop masked readouts out of the merge
  wire live_a = pulse_a_i & ~mask_a_i;
  wire live_b = pulse_b_i & ~mask_b_i;

  // Combine in AND or OR mode, or follow the one live readout
  wire recent_a = live_a | (win_a_reg != WIN_ZERO);
  wire recent_b = live_b | (win_b_reg != WIN_ZERO);
  wire hit_and = recent_a & recent_b & (live_a | live_b);
  wire hit_both = merge_or_i ? (live_a | live_b) : hit_and;

  reg hit;
  always @* begin
    case ({
      mask_a_i, mask_b_i
    })
      2'b00:   hit = hit_both;
      2'b01:   hit = live_a;
      2'b10:   hit = live_b;
      default: hit = 1'b0;
    endcase
  end

  // Reload a pulse's window to a - 1, so that pulses less than a cycles apart coincide
  wire [WIN_W-1:0] win_load = (window_i == WIN_ZERO) ? WIN_ZERO : window_i - 1'b1;

  always @(posedge clk) begin
    if (~rst_n | local_rst_i | flush_i) begin
      win_a_reg <= WIN_ZERO;
      win_b_reg <= WIN_ZERO;
    end else if (hit) begin
      win_a_reg <= WIN_ZERO;
      win_b_reg <= WIN_ZERO;
    end else begin
      if (live_a) begin
        win_a_reg <= win_load;
      end else if (win_a_reg != WIN_ZERO) begin
        win_a_reg <= win_a_reg - 1'b1;
      end

      if (live_b) begin
        win_b_reg <= win_load;
      end else if (win_b_reg != WIN_ZERO) begin
        win_b_reg <= win_b_reg - 1'b1;
      end
    end
  end

  always @(posedge clk) begin
    if (~rst_n | local_rst_i) begin
      hit_reg <= 1'b0;
    end else begin
      hit_reg <= hit;
    end
  end

  always @(posedge clk) begin
    if (~rst_n) begin
      unavail_reg <= 1'b0;
    end else begin
      unavail_reg <= mask_a_i & mask_b_i;
    end
  end

  assign hit_o = hit_reg;
  assign unavail_o = unavail_reg;

endmodule
