// Triplicated register testbench

module tk_tmr_reg_tb;

  localparam WATCHDOG_CYCLES = 100000;

  reg clk;
  string test_name;
  wire [2:0] done;
  integer total;
  string first;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tk_tmr_reg_lane #(
      .WIDTH(1),
      .RESET_VALUE(1'b1),
      .SEED(32'h0000_0011)
  ) u_lane1 (
      .clk (clk),
      .done(done[0])
  );

  tk_tmr_reg_lane #(
      .WIDTH(8),
      .RESET_VALUE(8'ha5),
      .SEED(32'h0000_0022)
  ) u_lane8 (
      .clk (clk),
      .done(done[1])
  );

  tk_tmr_reg_lane #(
      .WIDTH(37),
      .RESET_VALUE(37'h12_3456_789a),
      .SEED(32'h0000_0033)
  ) u_lane37 (
      .clk (clk),
      .done(done[2])
  );

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_tmr_reg_tb";
    end
    $display("%0s: voter under single upsets, widths 1, 8 and 37", test_name);
    wait (done == 3'b111);
    total = u_lane1.failures + u_lane8.failures + u_lane37.failures;
    first = u_lane37.first_failure;
    if (u_lane8.failures != 0) first = u_lane8.first_failure;
    if (u_lane1.failures != 0) first = u_lane1.first_failure;
    if (total == 0) begin
      $display("PASS %0s", test_name);
      $finish;
    end else begin
      $display("FAIL %0s: %0d mismatches, first: %0s", test_name, total, first);
      $fatal(1, "test failed");
    end
  end

endmodule
