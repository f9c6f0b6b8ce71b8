// Single-port RAM testbench

module tk_ram_sp_tb;

  localparam WATCHDOG_CYCLES = 100000;
  localparam LANES = 7;

  reg clk;
  string test_name;
  wire [LANES-1:0] done;
  integer total;
  string first;

  initial clk = 1'b0;
  always #5 clk = ~clk;

  // Cover flops, the flop limit, both macros, padding and width tiling
  tk_ram_sp_lane #(
      .DEPTH(64),
      .WIDTH(16),
      .KIND (0),
      .SEED (32'h301)
  ) u_flops (
      .clk (clk),
      .done(done[0])
  );

  tk_ram_sp_lane #(
      .DEPTH(48),
      .WIDTH(8),
      .KIND (0),
      .SEED (32'h302)
  ) u_flops_odd (
      .clk (clk),
      .done(done[1])
  );

  tk_ram_sp_lane #(
      .DEPTH(16),
      .WIDTH(256),
      .KIND (0),
      .SEED (32'h303)
  ) u_flops_limit (
      .clk (clk),
      .done(done[2])
  );

  tk_ram_sp_lane #(
      .DEPTH(64),
      .WIDTH(64),
      .USE_MACRO(1),
      .KIND(1),
      .SEED(32'h304)
  ) u_weights (
      .clk (clk),
      .done(done[3])
  );

  tk_ram_sp_lane #(
      .DEPTH(40),
      .WIDTH(63),
      .USE_MACRO(1),
      .KIND(1),
      .SEED(32'h305)
  ) u_macro_padded (
      .clk (clk),
      .done(done[4])
  );

  tk_ram_sp_lane #(
      .DEPTH(8),
      .WIDTH(600),
      .KIND (1),
      .SEED (32'h306)
  ) u_macro_wide (
      .clk (clk),
      .done(done[5])
  );

  tk_ram_sp_lane #(
      .DEPTH(300),
      .WIDTH(100),
      .KIND (2),
      .SEED (32'h307)
  ) u_macro_deep (
      .clk (clk),
      .done(done[6])
  );

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_ram_sp_tb";
    end
    $display("%0s: single-port RAM in flops and macros against an array model", test_name);
    wait (&done);
    total = u_flops.failures + u_flops_odd.failures + u_flops_limit.failures +
        u_weights.failures + u_macro_padded.failures + u_macro_wide.failures +
        u_macro_deep.failures;
    first = "";
    if (u_macro_deep.failures != 0) first = u_macro_deep.first_failure;
    if (u_macro_wide.failures != 0) first = u_macro_wide.first_failure;
    if (u_macro_padded.failures != 0) first = u_macro_padded.first_failure;
    if (u_weights.failures != 0) first = u_weights.first_failure;
    if (u_flops_limit.failures != 0) first = u_flops_limit.first_failure;
    if (u_flops_odd.failures != 0) first = u_flops_odd.first_failure;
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
