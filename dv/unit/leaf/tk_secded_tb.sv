// SEC-DED testbench

module tk_secded_tb;

  localparam LANES = 13;

  // Run a lighter sample under the slower event-driven simulator
`ifdef TB_LIGHT
  localparam SINGLE_WORDS = 24;
  localparam PAIR_WORDS = 1;
  localparam RANDOM_PAIRS = 1500;
`else
  localparam SINGLE_WORDS = 64;
  localparam PAIR_WORDS = 4;
  localparam RANDOM_PAIRS = 4000;
`endif

  string test_name;
  wire [LANES-1:0] done;
  integer total;
  string first;

  // Run one lane per width, with the check width that the code theory gives
  tk_secded_lane #(
      .DATA_W(4),
      .EXPECTED_CHK_W(4),
      .SEED(32'h101),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w4 (
      .done(done[0])
  );
  tk_secded_lane #(
      .DATA_W(8),
      .EXPECTED_CHK_W(5),
      .SEED(32'h102),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w8 (
      .done(done[1])
  );
  tk_secded_lane #(
      .DATA_W(11),
      .EXPECTED_CHK_W(5),
      .SEED(32'h103),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w11 (
      .done(done[2])
  );
  tk_secded_lane #(
      .DATA_W(12),
      .EXPECTED_CHK_W(6),
      .SEED(32'h104),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w12 (
      .done(done[3])
  );
  tk_secded_lane #(
      .DATA_W(20),
      .EXPECTED_CHK_W(6),
      .SEED(32'h105),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w20 (
      .done(done[4])
  );
  tk_secded_lane #(
      .DATA_W(26),
      .EXPECTED_CHK_W(6),
      .SEED(32'h106),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w26 (
      .done(done[5])
  );
  tk_secded_lane #(
      .DATA_W(27),
      .EXPECTED_CHK_W(7),
      .SEED(32'h107),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w27 (
      .done(done[6])
  );
  tk_secded_lane #(
      .DATA_W(32),
      .EXPECTED_CHK_W(7),
      .SEED(32'h108),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w32 (
      .done(done[7])
  );
  tk_secded_lane #(
      .DATA_W(48),
      .EXPECTED_CHK_W(7),
      .SEED(32'h109),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w48 (
      .done(done[8])
  );
  tk_secded_lane #(
      .DATA_W(56),
      .EXPECTED_CHK_W(7),
      .SEED(32'h10a),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w56 (
      .done(done[9])
  );
  tk_secded_lane #(
      .DATA_W(57),
      .EXPECTED_CHK_W(7),
      .SEED(32'h10b),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w57 (
      .done(done[10])
  );
  tk_secded_lane #(
      .DATA_W(58),
      .EXPECTED_CHK_W(8),
      .SEED(32'h10c),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w58 (
      .done(done[11])
  );
  tk_secded_lane #(
      .DATA_W(64),
      .EXPECTED_CHK_W(8),
      .SEED(32'h10d),
      .SINGLE_WORDS(SINGLE_WORDS),
      .PAIR_WORDS(PAIR_WORDS),
      .RANDOM_PAIRS(RANDOM_PAIRS)
  ) u_w64 (
      .done(done[12])
  );

  // Stop a hung run
  initial begin
    #100000000;
    $display("FAIL %0s: watchdog expired", test_name);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_secded_tb";
    end
    $display("%0s: SEC-DED code under every single error and sampled double errors", test_name);
    wait (&done);
    total = u_w4.failures + u_w8.failures + u_w11.failures + u_w12.failures + u_w20.failures +
        u_w26.failures + u_w27.failures + u_w32.failures + u_w48.failures + u_w56.failures +
        u_w57.failures + u_w58.failures + u_w64.failures;
    first = "";
    if (u_w64.failures != 0) first = u_w64.first_failure;
    if (u_w58.failures != 0) first = u_w58.first_failure;
    if (u_w57.failures != 0) first = u_w57.first_failure;
    if (u_w56.failures != 0) first = u_w56.first_failure;
    if (u_w48.failures != 0) first = u_w48.first_failure;
    if (u_w32.failures != 0) first = u_w32.first_failure;
    if (u_w27.failures != 0) first = u_w27.first_failure;
    if (u_w26.failures != 0) first = u_w26.first_failure;
    if (u_w20.failures != 0) first = u_w20.first_failure;
    if (u_w12.failures != 0) first = u_w12.first_failure;
    if (u_w11.failures != 0) first = u_w11.first_failure;
    if (u_w8.failures != 0) first = u_w8.first_failure;
    if (u_w4.failures != 0) first = u_w4.first_failure;
    if (total == 0) begin
      $display("PASS %0s", test_name);
      $finish;
    end else begin
      $display("FAIL %0s: %0d mismatches, first: %0s", test_name, total, first);
      $fatal(1, "test failed");
    end
  end

endmodule
