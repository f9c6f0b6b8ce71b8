// Two-port RAM testbench

module tk_ram_1r1w_tb;

  localparam WATCHDOG_CYCLES = 100000;
  localparam LANES = 6;

  reg clk;
  string test_name;
  wire [LANES-1:0] done;
  integer total;
  string first;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cover flops, the flop limit, the macro, padding and width tiling
  tk_ram_1r1w_lane #(
      .DEPTH(32),
      .WIDTH(16),
      .KIND (0),
      .SEED (32'h401)
  ) u_flops (
      .clk (clk),
      .done(done[0])
  );

  tk_ram_1r1w_lane #(
      .DEPTH(64),
      .WIDTH(64),
      .KIND (0),
      .SEED (32'h402)
  ) u_flops_limit (
      .clk (clk),
      .done(done[1])
  );

  tk_ram_1r1w_lane #(
      .DEPTH(256),
      .WIDTH(32),
      .USE_MACRO(1),
      .KIND(1),
      .SEED(32'h403)
  ) u_macro (
      .clk (clk),
      .done(done[2])
  );

  tk_ram_1r1w_lane #(
      .DEPTH(192),
      .WIDTH(24),
      .KIND (1),
      .SEED (32'h404)
  ) u_macro_rates (
      .clk (clk),
      .done(done[3])
  );

  tk_ram_1r1w_lane #(
      .DEPTH(100),
      .WIDTH(40),
      .USE_MACRO(1),
      .KIND(1),
      .SEED(32'h405)
  ) u_macro_tiled (
      .clk (clk),
      .done(done[4])
  );

  tk_ram_1r1w_lane #(
      .DEPTH(8),
      .WIDTH(8),
      .USE_MACRO(1),
      .KIND(1),
      .SEED(32'h406)
  ) u_macro_small (
      .clk (clk),
      .done(done[5])
  );

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_ram_1r1w_tb";
    end
    $display("%0s: two-port RAM in flops and macros against an array model", test_name);
    wait (&done);
    total = u_flops.failures + u_flops_limit.failures + u_macro.failures +
        u_macro_rates.failures + u_macro_tiled.failures + u_macro_small.failures;
    first = "";
    if (u_macro_small.failures != 0) first = u_macro_small.first_failure;
    if (u_macro_tiled.failures != 0) first = u_macro_tiled.first_failure;
    if (u_macro_rates.failures != 0) first = u_macro_rates.first_failure;
    if (u_macro.failures != 0) first = u_macro.first_failure;
    if (u_flops_limit.failures != 0) first = u_flops_limit.first_failure;
    if (u_flops.failures != 0) first = u_flops.first_failure;
    if (total == 0) begin
      $display("PASS %0s", test_name);
      $finish;
    end else begin
      $display("FAIL %0s: %0d mismatches, first: %0s", test_name, total, first);
      $fatal(1, "test failed");
    end
  end

endmodule
