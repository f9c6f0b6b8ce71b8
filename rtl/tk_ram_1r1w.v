// RAM with one read and one write port

module tk_ram_1r1w #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter USE_MACRO = 0
) (
    input clk,
    input rst_n,
    input rd_en_i,
    input [$clog2(DEPTH)-1:0] rd_addr_i,
    output [WIDTH-1:0] rd_data_o,
    input wr_en_i,
    input [$clog2(DEPTH)-1:0] wr_addr_i,
    input [WIDTH-1:0] wr_data_i,
    output mismatch_o
);

  localparam ADDR_W = $clog2(DEPTH);
  localparam FLOP_BITS_MAX = 4096;
  localparam SLICE_W = 32;
  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam MACRO_ADDR_W = 8;

  generate
    if (DEPTH < 2) begin : g_bad_depth
      $error("tk_ram_1r1w needs a DEPTH of at least 2");
    end else if (DEPTH * WIDTH <= FLOP_BITS_MAX && USE_MACRO == 0) begin : g_flops
      reg [WIDTH-1:0] mem[0:DEPTH-1];
      reg [WIDTH-1:0] rd_data_reg;

      // Read the old word when both ports meet on one address
      always @(posedge clk) begin
        if (wr_en_i) begin
          mem[wr_addr_i] <= wr_data_i;
        end
        if (rd_en_i) begin
          rd_data_reg <= mem[rd_addr_i];
        end
      end

      assign rd_data_o  = rd_data_reg;
      assign mismatch_o = 1'b0;

      /* verilator lint_off UNUSEDSIGNAL */  // the flop array has no control registers to reset
      wire unused_rst_n = rst_n;
      /* verilator lint_on UNUSEDSIGNAL */
    end else if (DEPTH <= 256) begin : g_macro
      wire [MACRO_ADDR_W-1:0] macro_rd_addr;
      wire [MACRO_ADDR_W-1:0] macro_wr_addr;
      wire [SLICES*SLICE_W-1:0] macro_wr_data;
      wire [SLICES*SLICE_W-1:0] macro_rd_data;
      (* unused *)
      wire [SLICES*SLICE_W-1:0] unused_b_dout;
      wire wr_pending_reg;
      wire [MACRO_ADDR_W-1:0] wr_addr_reg;
      reg [WIDTH-1:0] wr_data_reg;
      wire bypass_reg;
      reg [WIDTH-1:0] bypass_data_reg;
      wire write_mismatch;
      wire bypass_mismatch;

      // Widen addresses and data to the macro
      genvar b;
      for (b = 0; b < MACRO_ADDR_W; b = b + 1) begin : g_addr
        if (b < ADDR_W) begin : g_used
          assign macro_rd_addr[b] = rd_addr_i[b];
          assign macro_wr_addr[b] = wr_addr_i[b];
        end else begin : g_tied
          assign macro_rd_addr[b] = 1'b0;
          assign macro_wr_addr[b] = 1'b0;
        end
      end

      for (b = 0; b < SLICES * SLICE_W; b = b + 1) begin : g_wdata
        if (b < WIDTH) begin : g_used
          assign macro_wr_data[b] = wr_data_reg[b];
        end else begin : g_tied
          assign macro_wr_data[b] = 1'b0;
        end
      end

      // Delay each write by one cycle, so a read in the same cycle still finds the old word.
      // The macro has no collision handling, so a read that meets the delayed write takes its
      // data from the bypass register instead. The write enable, write address and bypass flag
      // are triplets, because one upset in them loses a write, misplaces it or hands a read
      // another word, each under a valid code. The data registers hold the caller's code words.
      tk_tmr_reg #(
          .WIDTH(MACRO_ADDR_W + 1)
      ) u_write (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (1'b1),
          .d_i       ({wr_en_i, wr_en_i ? macro_wr_addr : wr_addr_reg}),
          .q_o       ({wr_pending_reg, wr_addr_reg}),
          .mismatch_o(write_mismatch)
      );

      always @(posedge clk) begin
        if (wr_en_i) begin
          wr_data_reg <= wr_data_i;
        end
      end

      tk_tmr_reg #(
          .WIDTH(1)
      ) u_bypass (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (rd_en_i),
          .d_i       (wr_pending_reg && wr_addr_reg == macro_rd_addr),
          .q_o       (bypass_reg),
          .mismatch_o(bypass_mismatch)
      );

      always @(posedge clk) begin
        if (rd_en_i) begin
          bypass_data_reg <= wr_data_reg;
        end
      end

      assign mismatch_o = write_mismatch || bypass_mismatch;

      // Tile the macros over the width with BIST off and A_DLY and B_DLY tied high as the PDK requires
      genvar s;
      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        RM_IHPSG13_2P_256x32_c2_bm_bist u_macro (
            .A_CLK      (clk),
            .A_MEN      (rd_en_i),
            .A_WEN      (1'b0),
            .A_REN      (1'b1),
            .A_ADDR     (macro_rd_addr),
            .A_DIN      ({SLICE_W{1'b0}}),
            .A_DLY      (1'b1),
            .A_DOUT     (macro_rd_data[s*SLICE_W+:SLICE_W]),
            .A_BM       ({SLICE_W{1'b0}}),
            .A_BIST_CLK (1'b0),
            .A_BIST_EN  (1'b0),
            .A_BIST_MEN (1'b0),
            .A_BIST_WEN (1'b0),
            .A_BIST_REN (1'b0),
            .A_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
            .A_BIST_DIN ({SLICE_W{1'b0}}),
            .A_BIST_BM  ({SLICE_W{1'b0}}),
            .B_CLK      (clk),
            .B_MEN      (wr_pending_reg),
            .B_WEN      (1'b1),
            .B_REN      (1'b0),
            .B_ADDR     (wr_addr_reg),
            .B_DIN      (macro_wr_data[s*SLICE_W+:SLICE_W]),
            .B_DLY      (1'b1),
            .B_DOUT     (unused_b_dout[s*SLICE_W+:SLICE_W]),
            .B_BM       ({SLICE_W{1'b1}}),
            .B_BIST_CLK (1'b0),
            .B_BIST_EN  (1'b0),
            .B_BIST_MEN (1'b0),
            .B_BIST_WEN (1'b0),
            .B_BIST_REN (1'b0),
            .B_BIST_ADDR({MACRO_ADDR_W{1'b0}}),
            .B_BIST_DIN ({SLICE_W{1'b0}}),
            .B_BIST_BM  ({SLICE_W{1'b0}})
        );
      end

      assign rd_data_o = bypass_reg ? bypass_data_reg : macro_rd_data[WIDTH-1:0];

      // Leave the spare bits of the last slice open
      if (SLICES * SLICE_W > WIDTH) begin : g_spare
        (* unused *)
        wire [SLICES*SLICE_W-1:WIDTH] unused_rd_data;
        assign unused_rd_data = macro_rd_data[SLICES*SLICE_W-1:WIDTH];
      end
    end else begin : g_bad_shape
      $error("tk_ram_1r1w has no macro for DEPTH above 256");
    end
  endgenerate

endmodule
