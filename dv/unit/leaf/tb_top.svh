// Leaf testbench top helpers

  reg clk;
  string test_name;
  integer total = 0;
  string first = "";

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  // Take the test name from the command line
  task automatic start_test(input string default_name);
    begin
      if (!$value$plusargs("name=%s", test_name)) begin
        test_name = default_name;
      end
    end
  endtask

  // Add the mismatches of one lane, in lane order, so the first failing lane names the failure
  task automatic add_lane(input integer failures, input string first_failure);
    begin
      if (total == 0 && failures != 0) begin
        first = first_failure;
      end
      total = total + failures;
    end
  endtask

  // Print the verdict and end the run
  task automatic finish_test;
    begin
      if (total == 0) begin
        $display("PASS %0s", test_name);
        $finish;
      end else begin
        $display("FAIL %0s: %0d mismatches, first: %0s", test_name, total, first);
        $fatal(1, "test failed");
      end
    end
  endtask
