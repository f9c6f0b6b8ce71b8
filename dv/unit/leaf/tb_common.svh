// Testbench helpers shared by the leaf testbenches

  integer failures = 0;
  string first_failure = "";
  reg [31:0] random_state = 32'h2545_f491;

  // Seed the generator, never with zero
  task automatic seed_random(input [31:0] seed);
    random_state = (seed == 32'd0) ? 32'h2545_f491 : seed;
  endtask

  // Draw the next xorshift32 value
  task automatic draw(output [31:0] value);
    reg [31:0] x;
    begin
      x = random_state;
      x = x ^ (x << 13);
      x = x ^ (x >> 17);
      x = x ^ (x << 5);
      random_state = x;
      value = x;
    end
  endtask

  // Draw a value below limit
  task automatic draw_below(input integer limit, output integer value);
    reg [31:0] x;
    begin
      draw(x);
      value = x % limit;
    end
  endtask

  // Draw a wide word
  task automatic draw_wide(output reg [1023:0] value);
    reg [31:0] x;
    integer k;
    begin
      for (k = 0; k < 32; k = k + 1) begin
        draw(x);
        value[k*32+:32] = x;
      end
    end
  endtask

  // Record a mismatch and print the first few
  task automatic fail(input string message);
    begin
      if (failures == 0) begin
        first_failure = message;
      end
      failures = failures + 1;
      if (failures <= 10) begin
        $display("  mismatch at %0t: %0s", $time, message);
      end
    end
  endtask
