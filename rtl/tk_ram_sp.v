// Single-port RAM

module tk_ram_sp #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter USE_MACRO = 0
) (
    input clk,
    input en_i,
    input we_i,
    input [$clog2(DEPTH)-1:0] addr_i,
    input [WIDTH-1:0] wdata_i,
    output [WIDTH-1:0] rdata_o
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;
  localparam SLICE_W = 64;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam MACRO_ADDR_W = DEPTH <= 64 ? 6 : 9;

  generate
    if (DEPTH < 2) begin : g_bad_depth
      $error("tk_ram_sp needs a DEPTH of at least 2");
    end else if (DEPTH * WIDTH <= FLOP_BITS_MAX && USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rdata_reg;

      // Write through and hold the read word while disabled
      always @(posedge clk) begin
        if (en_i) begin
          if (we_i) begin
            mem[addr_i] <= wdata_i;
            rdata_reg   <= wdata_i;
          end else begin
            rdata_reg <= mem[addr_i];
          end
        end
      end

      assign rdata_o = rdata_reg;
    end else if (DEPTH <= 512) begin : g_macro
      wire [  MACRO_ADDR_W-1:0] macro_addr;
      wire [SLICES*SLICE_W-1:0] macro_wdata;
      wire [SLICES*SLICE_W-1:0] macro_rdata;

      // Widen address and data to the macro
      genvar b;
      for (b = 0; b < MACRO_ADDR_W; b = b + 1) begin : g_addr
        if (b < ADDR_W) begin : g_used
          assign macro_addr[b] = addr_i[b];
        end else begin : g_tied
          assign macro_addr[b] = 1'b0;
        end
      end

      for (b = 0; b < SLICES * SLICE_W; b = b + 1) begin : g_wdata
        if (b < WIDTH) begin : g_used
          assign macro_wdata[b] = wdata_i[b];
        end else begin : g_tied
          assign macro_wdata[b] = 1'b0;
        end
      end

      // Tile the macros over the width with BIST off and A_DLY tied high as the PDK recommends
      genvar s;
      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        if (DEPTH <= 64) begin : g_64
          RM_IHPSG13_1P_64x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en_i),
              .A_WEN      (we_i),
              .A_REN      (1'b1),
              .A_ADDR     (macro_addr),
              .A_DIN      (macro_wdata[s*SLICE_W+:SLICE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata[s*SLICE_W+:SLICE_W]),
              .A_BM       ({SLICE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
              .A_BIST_DIN ({SLICE_W{1'b0}}),
              .A_BIST_BM  ({SLICE_W{1'b0}})
          );
        end else begin : g_512
          RM_IHPSG13_1P_512x64_c2_bm_bist u_macro (
              .A_CLK      (clk),
              .A_MEN      (en_i),
              .A_WEN      (we_i),
              .A_REN      (1'b1),
              .A_ADDR     (macro_addr),
              .A_DIN      (macro_wdata[s*SLICE_W+:SLICE_W]),
              .A_DLY      (1'b1),
              .A_DOUT     (macro_rdata[s*SLICE_W+:SLICE_W]),
              .A_BM       ({SLICE_W{1'b1}}),
              .A_BIST_CLK (1'b0),
              .A_BIST_EN  (1'b0),
              .A_BIST_MEN (1'b0),
              .A_BIST_WEN (1'b0),
              .A_BIST_REN (1'b0),
              .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
              .A_BIST_DIN ({SLICE_W{1'b0}}),
              .A_BIST_BM  ({SLICE_W{1'b0}})
          );
        end
      end

      assign rdata_o = macro_rdata[WIDTH-1:0];

      // Leave the spare bits of the last slice open
      if (SLICES * SLICE_W > WIDTH) begin : g_spare
        (* unused *)
        wire [SLICES*SLICE_W-1:WIDTH] unused_rdata;
        assign unused_rdata = macro_rdata[SLICES*SLICE_W-1:WIDTH];
      end
    end else begin : g_bad_shape
      $error("tk_ram_sp has no macro for DEPTH above 512");
    end
  endgenerate

endmodule
