// RAM test lane helpers

  // Flop kind, shared by both RAM lanes
  localparam KIND_FLOPS = 0;

  localparam SLICES = (WIDTH + SLICE_W - 1) / SLICE_W;
  localparam ADDR_W = $clog2(DEPTH);
  localparam FLIPS = 8;

  // Array model
  reg [WIDTH-1:0] model_mem[0:DEPTH-1];
  integer reads;
  integer writes;

  // Request a flip of a stored bit, served by the lane's own generate blocks
  reg flip_request;
  integer flip_address;
  integer flip_bit;

  task automatic random_word(output [WIDTH-1:0] value);
    reg [1023:0] wide;
    begin
      draw_wide(wide);
      value = wide[WIDTH-1:0];
    end
  endtask

  // Flip a random stored bit in the design and in the model
  task automatic flip_random_bit;
    begin
      draw_below(DEPTH, flip_address);
      draw_below(WIDTH, flip_bit);
      flip_request = 1'b1;
      #1;
      flip_request = 1'b0;
      model_mem[flip_address][flip_bit] = ~model_mem[flip_address][flip_bit];
    end
  endtask
