// Voter under a single upset

module tmr_upset_harness (
    input clk,
    input rst_n,
    input load,
    input [3:0] data,
    input [1:0] upset_copy,
    input [3:0] upset_bits
);

  localparam WIDTH = 4;
  localparam [WIDTH-1:0] RESET_VALUE = 4'hA;

  wire [WIDTH-1:0] q;
  wire mismatch;

  tk_tmr_reg #(
      .WIDTH      (WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (load),
      .d_i       (data),
      .q_o       (q),
      .mismatch_o(mismatch)
  );

  // Steer the upset onto one copy; the proof script inverts the next-state bit of that
  // copy's flop wherever the matching flip wire is high
  wire upset_any = upset_copy != 2'd3 && upset_bits != 4'h0;
  (* keep *) wire [WIDTH-1:0] flip_copy0 = upset_copy == 2'd0 ? upset_bits : 4'h0;
  (* keep *) wire [WIDTH-1:0] flip_copy1 = upset_copy == 2'd1 ? upset_bits : 4'h0;
  (* keep *) wire [WIDTH-1:0] flip_copy2 = upset_copy == 2'd2 ? upset_bits : 4'h0;
  (* keep *) wire flip_c0_b0 = flip_copy0[0];
  (* keep *) wire flip_c0_b1 = flip_copy0[1];
  (* keep *) wire flip_c0_b2 = flip_copy0[2];
  (* keep *) wire flip_c0_b3 = flip_copy0[3];
  (* keep *) wire flip_c1_b0 = flip_copy1[0];
  (* keep *) wire flip_c1_b1 = flip_copy1[1];
  (* keep *) wire flip_c1_b2 = flip_copy1[2];
  (* keep *) wire flip_c1_b3 = flip_copy1[3];
  (* keep *) wire flip_c2_b0 = flip_copy2[0];
  (* keep *) wire flip_c2_b1 = flip_copy2[1];
  (* keep *) wire flip_c2_b2 = flip_copy2[2];
  (* keep *) wire flip_c2_b3 = flip_copy2[3];

  // Start from a reset
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  always @(*) begin
    if (first_reg) assume (!rst_n);
  end

  // Keep upsets single: a corrupted cycle is followed by a clean edge
  reg corrupt_reg;

  always @(posedge clk) begin
    corrupt_reg <= upset_any;
  end

  always @(*) begin
    if (corrupt_reg) assume (!upset_any);
  end

  // Model the register without redundancy
  reg [WIDTH-1:0] expect_reg;

  always @(posedge clk) begin
    if (!rst_n) expect_reg <= RESET_VALUE;
    else if (load) expect_reg <= data;
  end

  wire copies_agree = u_dut.copy0_reg == u_dut.copy1_reg && u_dut.copy0_reg == u_dut.copy2_reg;

  wire [WIDTH-1:0] majority = (u_dut.copy0_reg & u_dut.copy1_reg) |
      (u_dut.copy0_reg & u_dut.copy2_reg) | (u_dut.copy1_reg & u_dut.copy2_reg);

  // Output the bitwise majority of the copies
  always @(posedge clk) begin
    if (!first_reg) a_majority : assert (q == majority);
  end

  // Vote out the corrupted copy in every cycle
  always @(posedge clk) begin
    if (!first_reg) a_vote : assert (q == expect_reg);
  end

  // Agree again one edge after the upset
  always @(posedge clk) begin
    if (!first_reg) a_repair : assert (corrupt_reg || copies_agree);
  end

  // Flag exactly the corrupted cycles
  always @(posedge clk) begin
    if (!first_reg) a_flag : assert (mismatch == corrupt_reg);
  end

endmodule
