// Triplicated register checker

module tk_tmr_reg_chk #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0
) (
    input clk,
    input rst_n,
    input load_i,
    input [WIDTH-1:0] d_i,
    input [WIDTH-1:0] q_o,
    input mismatch_o,
    input [WIDTH-1:0] copy0_reg,
    input [WIDTH-1:0] copy1_reg,
    input [WIDTH-1:0] copy2_reg
);

  // Start the checks that look one edge back after the first edge
  reg past_valid;

  initial past_valid = 1'b0;

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  wire [WIDTH-1:0] majority;
  wire copies_differ;
  wire copies_known;

  assign majority = (copy0_reg & copy1_reg) | (copy0_reg & copy2_reg) | (copy1_reg & copy2_reg);
  assign copies_differ = copy0_reg != copy1_reg || copy0_reg != copy2_reg;
  assign copies_known = !$isunknown({copy0_reg, copy1_reg, copy2_reg});

  // Vote bit by bit
  a_vote :
  assert property (@(posedge clk) copies_known |-> q_o == majority)
  else $error("%m: q_o is not the majority of the copies");

  // Flag exactly the cycles in which the copies differ
  a_mismatch :
  assert property (@(posedge clk) copies_known |-> mismatch_o == copies_differ)
  else $error("%m: mismatch_o does not match the copies");

  // Load the reset value
  a_reset :
  assert property (@(posedge clk) past_valid && !$past(rst_n) |-> q_o === RESET_VALUE)
  else $error("%m: q_o is not the reset value after reset");

  // Load new data
  a_load :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && $past(
      load_i
  ) |-> q_o === $past(
      d_i
  ))
  else $error("%m: q_o did not take d_i");

  // Keep the voted value while idle
  a_refresh :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) && !$past(
      load_i
  ) |-> q_o === $past(
      q_o
  ))
  else $error("%m: q_o changed without a load");

endmodule

bind tk_tmr_reg tk_tmr_reg_chk #(
    .WIDTH(WIDTH),
    .RESET_VALUE(RESET_VALUE)
) u_tk_tmr_reg_chk (
    .clk(clk),
    .rst_n(rst_n),
    .load_i(load_i),
    .d_i(d_i),
    .q_o(q_o),
    .mismatch_o(mismatch_o),
    .copy0_reg(copy0_reg),
    .copy1_reg(copy1_reg),
    .copy2_reg(copy2_reg)
);
