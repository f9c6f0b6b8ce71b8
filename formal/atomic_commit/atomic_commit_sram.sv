// Shadow macro with free read data

module RM_IHPSG13_1P_512x64_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [8:0] A_ADDR,
    input [63:0] A_DIN,
    input A_DLY,
    output [63:0] A_DOUT,
    input [63:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [8:0] A_BIST_ADDR,
    input [63:0] A_BIST_DIN,
    input [63:0] A_BIST_BM
);

  // Leave the read data undriven; the proof script turns it into a free value in every
  // cycle, which covers any content the shadow set can hold
  wire [63:0] read_data;

  assign A_DOUT = read_data;

endmodule
