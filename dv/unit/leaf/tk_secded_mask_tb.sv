// SEC-DED mask equality testbench

module tk_secded_mask_tb;

  // Widths of the design instances, then the widths of the SEC-DED testbench, from
  // the lowest slice up
  localparam PAIRS = 13;
  localparam [PAIRS*8-1:0] WIDTHS = {
    8'd64, 8'd58, 8'd57, 8'd48, 8'd27, 8'd26, 8'd12, 8'd11, 8'd8, 8'd4, 8'd56, 8'd32, 8'd20
  };

  string test_name;
  wire [PAIRS-1:0] done;
  wire [PAIRS*32-1:0] compared;
  wire [PAIRS*32-1:0] failures;
  wire [PAIRS*8*96-1:0] first_failure;
  integer total_compared;
  integer total_failures;
  integer index;

  // Compare the current and reference modules at each width
  genvar pair;
  generate
    for (pair = 0; pair < PAIRS; pair = pair + 1) begin : g_pair
      tk_secded_mask_pair #(
          .DATA_W(WIDTHS[8*pair+:8])
      ) u_pair (
          .done(done[pair]),
          .compared(compared[32*pair+:32]),
          .failures(failures[32*pair+:32]),
          .first_failure(first_failure[8*96*pair+:8*96])
      );
    end
  endgenerate

  initial begin
    #1000000;
    $display("FAIL %0s: watchdog expired", test_name);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_secded_mask_tb";
    end
    $display("%0s: SEC-DED masks against the reference modules at %0d widths", test_name, PAIRS);
    wait (&done);

    // Report each width and sum the comparisons
    total_compared = 0;
    total_failures = 0;
    for (index = 0; index < PAIRS; index = index + 1) begin
      $display("%0s: width %0d, %0d bits compared, %0d mismatches", test_name, WIDTHS[8*index+:8],
               compared[32*index+:32], failures[32*index+:32]);
      if (failures[32*index+:32] != 0) begin
        $display("%0s: first mismatch at %0s", test_name, first_failure[8*96*index+:8*96]);
      end
      total_compared = total_compared + compared[32*index+:32];
      total_failures = total_failures + failures[32*index+:32];
    end

    if (total_failures == 0 && total_compared != 0) begin
      $display("PASS %0s", test_name);
      $finish;
    end else begin
      $display("FAIL %0s: %0d of %0d bits differ", test_name, total_failures, total_compared);
      $fatal(1, "test failed");
    end
  end

endmodule
