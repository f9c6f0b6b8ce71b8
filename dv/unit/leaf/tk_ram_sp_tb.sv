// Single-port RAM testbench

module tk_ram_sp_tb;

  localparam WATCHDOG_CYCLES = 100000;
  localparam LANES = 7;

  `include "tb_top.svh"

  wire [LANES-1:0] done;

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

  initial begin
    start_test("tk_ram_sp_tb");
    $display("%0s: single-port RAM in flops and macros against an array model", test_name);
    wait (&done);
    add_lane(u_flops.failures, u_flops.first_failure);
    add_lane(u_flops_odd.failures, u_flops_odd.first_failure);
    add_lane(u_flops_limit.failures, u_flops_limit.first_failure);
    add_lane(u_weights.failures, u_weights.first_failure);
    add_lane(u_macro_padded.failures, u_macro_padded.first_failure);
    add_lane(u_macro_wide.failures, u_macro_wide.first_failure);
    add_lane(u_macro_deep.failures, u_macro_deep.first_failure);
    finish_test;
  end

endmodule
