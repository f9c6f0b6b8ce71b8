// FIFO testbench

module tk_fifo_tb;

  localparam WATCHDOG_CYCLES = 200000;

  // Let the illegal requests through only where no checker is bound
`ifdef TB_ILLEGAL
  localparam ILLEGAL = 1;
`else
  localparam ILLEGAL = 0;
`endif

  `include "tb_top.svh"

  wire [4:0] done;

  tk_fifo_lane #(
      .WIDTH(8),
      .DEPTH(4),
      .TMR_PTRS(0),
      .SEED(32'h201),
      .ILLEGAL(ILLEGAL)
  ) u_plain4 (
      .clk (clk),
      .done(done[0])
  );

  tk_fifo_lane #(
      .WIDTH(13),
      .DEPTH(16),
      .TMR_PTRS(0),
      .SEED(32'h202),
      .ILLEGAL(ILLEGAL)
  ) u_plain16 (
      .clk (clk),
      .done(done[1])
  );

  tk_fifo_lane #(
      .WIDTH(5),
      .DEPTH(2),
      .TMR_PTRS(1),
      .SEED(32'h203),
      .ILLEGAL(ILLEGAL)
  ) u_tmr2 (
      .clk (clk),
      .done(done[2])
  );

  tk_fifo_lane #(
      .WIDTH(16),
      .DEPTH(8),
      .TMR_PTRS(1),
      .SEED(32'h204),
      .ILLEGAL(ILLEGAL)
  ) u_tmr8 (
      .clk (clk),
      .done(done[3])
  );

  tk_fifo_lane #(
      .WIDTH(40),
      .DEPTH(32),
      .TMR_PTRS(1),
      .SEED(32'h205),
      .ILLEGAL(ILLEGAL)
  ) u_tmr32 (
      .clk (clk),
      .done(done[4])
  );

  initial begin
    start_test("tk_fifo_tb");
    $display("%0s: FIFO against a queue model, plain and with triplicated pointers%0s", test_name,
             ILLEGAL ? ", with illegal requests" : "");
    wait (&done);
    add_lane(u_plain4.failures, u_plain4.first_failure);
    add_lane(u_plain16.failures, u_plain16.first_failure);
    add_lane(u_tmr2.failures, u_tmr2.first_failure);
    add_lane(u_tmr8.failures, u_tmr8.first_failure);
    add_lane(u_tmr32.failures, u_tmr32.first_failure);
    finish_test;
  end

endmodule
