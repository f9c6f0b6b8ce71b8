// Two-port RAM testbench

module tk_ram_1r1w_tb;

  localparam WATCHDOG_CYCLES = 100000;
  localparam LANES = 6;

  `include "tb_top.svh"

  wire [LANES-1:0] done;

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

  initial begin
    start_test("tk_ram_1r1w_tb");
    $display("%0s: two-port RAM in flops and macros against an array model", test_name);
    wait (&done);
    add_lane(u_flops.failures, u_flops.first_failure);
    add_lane(u_flops_limit.failures, u_flops_limit.first_failure);
    add_lane(u_macro.failures, u_macro.first_failure);
    add_lane(u_macro_rates.failures, u_macro_rates.first_failure);
    add_lane(u_macro_tiled.failures, u_macro_tiled.first_failure);
    add_lane(u_macro_small.failures, u_macro_small.first_failure);
    finish_test;
  end

endmodule
