// Single-port RAM test lane

module tk_ram_sp_lane #(
    parameter DEPTH = 64,
    parameter WIDTH = 64,
    parameter USE_MACRO = 0,
    parameter KIND = 0,
    parameter [31:0] SEED = 1,
    parameter RANDOM_CYCLES = 3000
) (
    input clk,
    output reg done
);

  localparam SLICE_W = 64;

  `include "tb_common.svh"
  `include "tb_ram_lane.svh"

  // Macro kinds, named by the stored array each one holds
  localparam KIND_MACRO_64 = 1;
  localparam KIND_MACRO_512 = 2;

  reg en_i;
  reg we_i;
  reg [ADDR_W-1:0] addr_i;
  reg [WIDTH-1:0] wdata_i;
  wire [WIDTH-1:0] rdata_o;

  // Model read data
  reg [WIDTH-1:0] model_rdata;
  reg rdata_known;

  tk_ram_sp #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .USE_MACRO(USE_MACRO)
  ) dut (
      .clk    (clk),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (addr_i),
      .wdata_i(wdata_i),
      .rdata_o(rdata_o)
  );

  // Flip a stored bit through the array that the expected implementation holds, so a build
  // that picked another implementation does not compile
  genvar s;
  generate
    if (KIND == KIND_FLOPS) begin : g_flip_flops
      initial begin
        forever begin
          @(posedge flip_request);
          dut.g_flops.mem[flip_address][flip_bit] = ~dut.g_flops.mem[flip_address][flip_bit];
        end
      end
    end else if (KIND == KIND_MACRO_64) begin : g_flip_64
      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        initial begin
          forever begin
            @(posedge flip_request);
            if (flip_bit / SLICE_W == s) begin
              dut.g_macro.g_slice[s].g_64.u_macro.mem[flip_address][flip_bit%SLICE_W] =
                  ~dut.g_macro.g_slice[s].g_64.u_macro.mem[flip_address][flip_bit%SLICE_W];
            end
          end
        end
      end
    end else if (KIND == KIND_MACRO_512) begin : g_flip_512
      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        initial begin
          forever begin
            @(posedge flip_request);
            if (flip_bit / SLICE_W == s) begin
              dut.g_macro.g_slice[s].g_512.u_macro.mem[flip_address][flip_bit%SLICE_W] =
                  ~dut.g_macro.g_slice[s].g_512.u_macro.mem[flip_address][flip_bit%SLICE_W];
            end
          end
        end
      end
    end
  endgenerate

  // Drive one cycle from a falling edge, step the model at the rising edge and check at the next
  // falling edge
  task automatic cycle(input enable, input write, input integer address, input string where);
    reg [WIDTH-1:0] value;
    begin
      random_word(value);
      en_i = enable;
      we_i = write;
      addr_i = address[ADDR_W-1:0];
      wdata_i = value;
      @(posedge clk);
      if (enable) begin
        if (write) begin
          model_mem[address] = value;
          model_rdata = value;
          writes = writes + 1;
        end else begin
          model_rdata = model_mem[address];
          reads = reads + 1;
        end
        rdata_known = 1'b1;
      end
      @(negedge clk);
      if (rdata_known && rdata_o !== model_rdata) begin
        fail($sformatf(
             "%0dx%0d M%0d %0s at %0d: rdata %h, model %h",
             DEPTH,
             WIDTH,
             USE_MACRO,
             where,
             address,
             rdata_o,
             model_rdata
             ));
      end
    end
  endtask

  integer k;
  integer address;
  integer last_address;
  integer roll;
  reg enable;
  reg write;

  initial begin
    done = 1'b0;
    seed_random(SEED);
    reads = 0;
    writes = 0;
    rdata_known = 1'b0;
    flip_request = 1'b0;
    en_i = 1'b0;
    we_i = 1'b0;
    addr_i = {ADDR_W{1'b0}};
    wdata_i = {WIDTH{1'b0}};
    @(negedge clk);

    // Write every word, since the memory starts unknown
    for (k = 0; k < DEPTH; k = k + 1) begin
      cycle(1'b1, 1'b1, k, "initial write");
    end

    // Mix reads, writes and idle cycles, often on the last address
    last_address = 0;
    for (k = 0; k < RANDOM_CYCLES; k = k + 1) begin
      draw_below(100, roll);
      enable = roll < 75;
      draw_below(100, roll);
      write = roll < 40;
      draw_below(100, roll);
      if (roll < 25) begin
        address = last_address;
      end else begin
        draw_below(DEPTH, address);
      end
      cycle(enable, write, address, enable ? (write ? "write" : "read") : "idle");
      last_address = address;
    end

    // Flip stored bits from outside and read them back
    for (k = 0; k < FLIPS; k = k + 1) begin
      flip_random_bit;
      cycle(1'b1, 1'b0, flip_address, "read of a flipped bit");
    end

    $display("  %0dx%0d USE_MACRO %0d kind %0d: %0d reads, %0d writes, %0d stored bits flipped",
             DEPTH, WIDTH, USE_MACRO, KIND, reads, writes, FLIPS);
    done = 1'b1;
  end

endmodule
