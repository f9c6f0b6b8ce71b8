// Behavioural model of the 256x32 two-port SRAM macro

module RM_IHPSG13_2P_256x32_c2_bm_bist (
    input A_CLK,
    input A_MEN,
    input A_WEN,
    input A_REN,
    input [7:0] A_ADDR,
    input [31:0] A_DIN,
    input A_DLY,
    output [31:0] A_DOUT,
    input [31:0] A_BM,
    input A_BIST_CLK,
    input A_BIST_EN,
    input A_BIST_MEN,
    input A_BIST_WEN,
    input A_BIST_REN,
    input [7:0] A_BIST_ADDR,
    input [31:0] A_BIST_DIN,
    input [31:0] A_BIST_BM,
    input B_CLK,
    input B_MEN,
    input B_WEN,
    input B_REN,
    input [7:0] B_ADDR,
    input [31:0] B_DIN,
    input B_DLY,
    output [31:0] B_DOUT,
    input [31:0] B_BM,
    input B_BIST_CLK,
    input B_BIST_EN,
    input B_BIST_MEN,
    input B_BIST_WEN,
    input B_BIST_REN,
    input [7:0] B_BIST_ADDR,
    input [31:0] B_BIST_DIN,
    input [31:0] B_BIST_BM
);

  localparam WORDS = 256;
  localparam BITS = 32;
  localparam ADDR_W = 8;
  localparam BIST_W = 2 * BITS + ADDR_W + 5;

  reg [BITS-1:0] mem[0:WORDS-1];
  reg [BITS-1:0] a_dout_reg;
  reg [BITS-1:0] b_dout_reg;
  wire [BITS-1:0] a_written;
  wire [BITS-1:0] b_written;
  wire [2*BIST_W-1:0] bist_port;
  wire a_write;
  wire b_write;
  wire a_read;
  wire b_read;
  wire a_unknown;
  wire b_unknown;
  wire same_address;

  assign bist_port = {
    A_BIST_CLK,
    A_BIST_EN,
    A_BIST_MEN,
    A_BIST_WEN,
    A_BIST_REN,
    A_BIST_ADDR,
    A_BIST_DIN,
    A_BIST_BM,
    B_BIST_CLK,
    B_BIST_EN,
    B_BIST_MEN,
    B_BIST_WEN,
    B_BIST_REN,
    B_BIST_ADDR,
    B_BIST_DIN,
    B_BIST_BM
  };

  // Decode each port
  assign a_write = A_MEN === 1'b1 && A_WEN === 1'b1;
  assign b_write = B_MEN === 1'b1 && B_WEN === 1'b1;
  assign a_read = A_MEN === 1'b1 && A_REN === 1'b1;
  assign b_read = B_MEN === 1'b1 && B_REN === 1'b1;
  // Flag an unknown control, or an unknown address on an access
  assign a_unknown = A_MEN !== 1'b0 && ((^{A_MEN, A_WEN, A_REN}) === 1'bx ||
      ((A_WEN | A_REN) !== 1'b0 && (^A_ADDR) === 1'bx));
  assign b_unknown = B_MEN !== 1'b0 && ((^{B_MEN, B_WEN, B_REN}) === 1'bx ||
      ((B_WEN | B_REN) !== 1'b0 && (^B_ADDR) === 1'bx));
  assign same_address = A_ADDR === B_ADDR;
  assign a_written = (mem[A_ADDR] & ~A_BM) | (A_DIN & A_BM);
  assign b_written = (mem[B_ADDR] & ~B_BM) | (B_DIN & B_BM);

  // Refuse any use of the BIST ports, which the model leaves out, a wrong delay setting and two clocks
  always @(posedge A_CLK) begin
    if (bist_port !== {(2 * BIST_W) {1'b0}}) begin
      $error("%m: the BIST ports must be tied low");
    end
    if (A_DLY !== 1'b1 || B_DLY !== 1'b1) begin
      $error("%m: A_DLY and B_DLY must be tied high");
    end
    if (B_CLK !== 1'b1) begin
      $error("%m: the model needs one clock on A_CLK and B_CLK");
    end
  end

  // Write both ports, and spoil a word that both write at once
  always @(posedge A_CLK) begin
    if (a_write && b_write && same_address) begin
      mem[A_ADDR] <= {BITS{1'bx}};
    end else begin
      if (a_write && !a_unknown) begin
        mem[A_ADDR] <= a_written;
      end
      if (b_write && !b_unknown) begin
        mem[B_ADDR] <= b_written;
      end
    end
  end

  // Read or write through, and give x where the other port writes the same word
  always @(posedge A_CLK) begin
    if (a_unknown || (a_read && b_write && same_address)) begin
      a_dout_reg <= {BITS{1'bx}};
    end else if (a_read) begin
      a_dout_reg <= a_write ? a_written : mem[A_ADDR];
    end
    if (b_unknown || (b_read && a_write && same_address)) begin
      b_dout_reg <= {BITS{1'bx}};
    end else if (b_read) begin
      b_dout_reg <= b_write ? b_written : mem[B_ADDR];
    end
  end

  assign A_DOUT = a_dout_reg;
  assign B_DOUT = b_dout_reg;

endmodule
