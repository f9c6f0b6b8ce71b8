// Triplicated register with vote and refresh

module tk_tmr_reg #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input load_i,
    input [WIDTH-1:0] d_i,
    output [WIDTH-1:0] q_o,
    output mismatch_o
);

  // Keep the copies apart because synthesis merges equal registers
  (* keep *)
  reg  [WIDTH-1:0] copy0_reg;
  (* keep *)
  reg  [WIDTH-1:0] copy1_reg;
  (* keep *)
  reg  [WIDTH-1:0] copy2_reg;

  wire [WIDTH-1:0] vote;
  wire [WIDTH-1:0] copy_next;

  // Vote bitwise
  assign vote = (copy0_reg & copy1_reg) | (copy0_reg & copy2_reg) | (copy1_reg & copy2_reg);

  // Load new data or refresh with the vote
  assign copy_next = load_i ? d_i : vote;

  always @(posedge clk) begin
    if (!rst_n) begin
      copy0_reg <= RESET_VALUE;
    end else begin
      copy0_reg <= copy_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy1_reg <= RESET_VALUE;
    end else begin
      copy1_reg <= copy_next;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      copy2_reg <= RESET_VALUE;
    end else begin
      copy2_reg <= copy_next;
    end
  end

  assign q_o = vote;
  assign mismatch_o = |((copy0_reg ^ copy1_reg) | (copy0_reg ^ copy2_reg));

endmodule
