// Behavioural model of the 64x64 single-port SRAM macro

module RM_IHPSG13_1P_64x64_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [5:0] A_ADDR,
    input [63:0] A_DIN,
    input A_DLY,
    output [63:0] A_DOUT,
    input [63:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [5:0] A_BIST_ADDR,
    input [63:0] A_BIST_DIN,
    input [63:0] A_BIST_BM
);

  localparam WORDS = 64;
  localparam BITS = 64;
  localparam ADDR_W = 6;

  reg [BITS-1:0] mem[0:WORDS-1];
  reg [BITS-1:0] dout_reg;
  wire [BITS-1:0] written;
  wire unknown;
  wire [2*BITS+ADDR_W+4:0] bist_port;

  // Flag an unknown control, or an unknown address on an access
  assign unknown = A_MEN !== 1'b0 && ((^{A_MEN, A_WEN, A_REN}) === 1'bx ||
      ((A_WEN | A_REN) !== 1'b0 && (^A_ADDR) === 1'bx));
  assign written = (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign bist_port = {
    A_BIST_CLK, A_BIST_EN, A_BIST_MEN, A_BIST_WEN, A_BIST_REN, A_BIST_ADDR, A_BIST_DIN, A_BIST_BM
  };

  // Refuse any use of the BIST port, which the model leaves out, and a wrong delay setting
  always @(posedge A_CLK) begin
    if (bist_port !== {(2 * BITS + ADDR_W + 5) {1'b0}}) begin
      $error("%m: the BIST port must be tied low");
    end
    if (A_DLY !== 1'b1) begin
      $error("%m: A_DLY must be tied high");
    end
  end

  // Read, write under the bit mask, or write through
  always @(posedge A_CLK) begin
    if (unknown) begin
      dout_reg <= {BITS{1'bx}};
    end else if (A_MEN) begin
      if (A_WEN) begin
        mem[A_ADDR] <= written;
        if (A_REN) begin
          dout_reg <= written;
        end
      end else if (A_REN) begin
        dout_reg <= mem[A_ADDR];
      end
    end
  end

  assign A_DOUT = dout_reg;

endmodule
