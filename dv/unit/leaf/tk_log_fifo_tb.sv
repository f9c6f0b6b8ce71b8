// Log FIFO testbench

module tk_log_fifo_tb;

  localparam WATCHDOG_CYCLES = 400000;

  `include "tb_top.svh"

  wire [2:0] done;

  tk_log_fifo_lane #(
      .WIDTH(56),
      .DEPTH(32),
      .SEED (32'h301)
  ) u_fault (
      .clk (clk),
      .done(done[0])
  );

  tk_log_fifo_lane #(
      .WIDTH(60),
      .DEPTH(32),
      .SEED (32'h302)
  ) u_mask (
      .clk (clk),
      .done(done[1])
  );

  tk_log_fifo_lane #(
      .WIDTH(13),
      .DEPTH(4),
      .SEED (32'h303)
  ) u_small (
      .clk (clk),
      .done(done[2])
  );

  initial begin
    start_test("tk_log_fifo_tb");
    $display("%0s: log FIFO and its walk against a slot model, with upsets", test_name);
    wait (&done);
    add_lane(u_fault.failures, u_fault.first_failure);
    add_lane(u_mask.failures, u_mask.first_failure);
    add_lane(u_small.failures, u_small.first_failure);
    finish_test;
  end

endmodule
