// Synchronizer and reset synchronizer testbench

module tk_sync_tb;

  localparam WATCHDOG_CYCLES = 20000;
  localparam CYCLES = 4000;
  localparam HISTORY = 8;

  reg clk;
  reg rst_n;
  reg [7:0] async_i;
  wire sync1_o;
  wire [7:0] sync8_o;
  reg reset_line;
  wire rst2_n_o;
  wire rst3_n_o;
  string test_name;

  `include "tb_common.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tk_sync_2ff u_sync1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i[0]),
      .sync_o (sync1_o)
  );

  tk_sync_2ff #(
      .WIDTH(8),
      .RESET_VALUE(8'h5a)
  ) u_sync8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i),
      .sync_o (sync8_o)
  );

  tk_reset_sync u_reset2 (
      .clk    (clk),
      .rst_n_i(reset_line),
      .rst_n_o(rst2_n_o)
  );

  tk_reset_sync #(
      .STAGES(3)
  ) u_reset3 (
      .clk    (clk),
      .rst_n_i(reset_line),
      .rst_n_o(rst3_n_o)
  );

  // Sample history: entry 0 is the value sampled at the latest edge
  reg [7:0] input_history[0:HISTORY-1];
  reg reset_history[0:HISTORY-1];
  reg line_history[0:HISTORY-1];
  integer edges;
  integer k;

  always @(posedge clk) begin
    for (k = HISTORY - 1; k > 0; k = k - 1) begin
      input_history[k] <= input_history[k-1];
      reset_history[k] <= reset_history[k-1];
      line_history[k]  <= line_history[k-1];
    end
    input_history[0] <= async_i;
    reset_history[0] <= rst_n;
    line_history[0] <= reset_line;
    edges <= edges + 1;
  end

  // Change the inputs at random points inside the cycle, away from the edges
  integer offset;
  reg [31:0] x;

  initial begin
    async_i = 8'h00;
    forever begin
      draw_below(9, offset);
      #(offset + 1);
      draw(x);
      async_i = x[7:0];
      @(posedge clk);
    end
  end

  // Check every cycle against the sample history
  reg [7:0] expected8;
  reg expected1;
  integer checks;
  integer rises2;
  integer rises3;
  integer falls2;
  integer falls3;
  reg last2;
  reg last3;

  initial begin
    checks = 0;
    forever begin
      @(negedge clk);
      if (edges >= 3) begin
        if (!reset_history[0]) begin
          expected8 = 8'h5a;
          expected1 = 1'b0;
        end else if (!reset_history[1]) begin
          expected8 = 8'h5a;
          expected1 = 1'b0;
        end else begin
          expected8 = input_history[1];
          expected1 = input_history[1][0];
        end
        if (sync8_o !== expected8 || sync1_o !== expected1) begin
          fail($sformatf(
               "sync: outputs %h %b, expected %h %b", sync8_o, sync1_o, expected8, expected1));
        end
        checks = checks + 1;
      end
      if (edges >= 4) begin
        if (rst2_n_o !== line_history[1] || rst3_n_o !== line_history[2]) begin
          fail($sformatf(
               "reset sync: outputs %b %b, expected %b %b",
               rst2_n_o,
               rst3_n_o,
               line_history[1],
               line_history[2]
               ));
        end
      end
    end
  end

  // Measure edges from each change of the reset line to each output
  integer line_edges;
  reg line_level;

  initial begin
    rises2 = 0;
    rises3 = 0;
    falls2 = 0;
    falls3 = 0;
    line_edges = 0;
    line_level = 1'b0;
    last2 = 1'b0;
    last3 = 1'b0;
    forever begin
      @(posedge clk);
      #1;
      if (line_history[0] !== line_level) begin
        line_level = line_history[0];
        line_edges = 1;
      end else begin
        line_edges = line_edges + 1;
      end
      if (edges > 4 && rst2_n_o !== last2) begin
        if (line_edges != 2) begin
          fail($sformatf("reset sync 2: output moved %0d edges after the line", line_edges));
        end
        if (rst2_n_o) rises2 = rises2 + 1;
        else falls2 = falls2 + 1;
      end
      if (edges > 4 && rst3_n_o !== last3) begin
        if (line_edges != 3) begin
          fail($sformatf("reset sync 3: output moved %0d edges after the line", line_edges));
        end
        if (rst3_n_o) rises3 = rises3 + 1;
        else falls3 = falls3 + 1;
      end
      last2 = rst2_n_o;
      last3 = rst3_n_o;
    end
  end

  // Stop a hung run
  initial begin
    repeat (WATCHDOG_CYCLES) @(posedge clk);
    $display("FAIL %0s: watchdog expired after %0d cycles", test_name, WATCHDOG_CYCLES);
    $fatal(1, "watchdog");
  end

  integer step;
  integer hold;

  initial begin
    if (!$value$plusargs("name=%s", test_name)) begin
      test_name = "tk_sync_tb";
    end
    $display("%0s: synchronizer latency and reset synchronizer edges", test_name);
    seed_random(32'h501);
    edges = 0;
    rst_n = 1'b0;
    reset_line = 1'b0;

    // Hold both resets, then release them off the clock edges
    repeat (5) @(posedge clk);
    #3;
    rst_n = 1'b1;
    reset_line = 1'b1;

    // Pulse the resets at random points, each held for 4 to 11 cycles and 4 cycles apart
    for (step = 0; step < CYCLES; step = step + 1) begin
      @(posedge clk);
      draw_below(200, hold);
      if (hold == 0) begin
        draw_below(8, hold);
        draw_below(9, offset);
        #(offset + 1);
        rst_n = 1'b0;
        reset_line = 1'b0;
        repeat (hold + 4) @(posedge clk);
        draw_below(9, offset);
        #(offset + 1);
        rst_n = 1'b1;
        reset_line = 1'b1;
        repeat (4) @(posedge clk);
      end
    end

    $display("  %0d synchronizer cycles checked", checks);
    $display("  reset sync 2: %0d releases and %0d assertions, reset sync 3: %0d and %0d", rises2,
             falls2, rises3, falls3);
    if (rises2 < 5 || rises3 < 5 || falls2 < 5 || falls3 < 5) begin
      fail("too few reset pulses to measure");
    end
    if (failures == 0) begin
      $display("PASS %0s", test_name);
      $finish;
    end else begin
      $display("FAIL %0s: %0d mismatches, first: %0s", test_name, failures, first_failure);
      $fatal(1, "test failed");
    end
  end

endmodule
