// Two-port RAM test lane

module tk_ram_1r1w_lane #(
    parameter DEPTH = 256,
    parameter WIDTH = 32,
    parameter USE_MACRO = 0,
    parameter KIND = 0,
    parameter [31:0] SEED = 1,
    parameter RANDOM_CYCLES = 3000
) (
    input clk,
    output reg done
);

  localparam SLICE_W = 32;

  `include "tb_common.svh"
  `include "tb_ram_lane.svh"

  // Macro kinds, named by the stored array each one holds
  localparam KIND_MACRO = 1;

  reg rst_n;
  reg rd_en_i;
  reg [ADDR_W-1:0] rd_addr_i;
  wire [WIDTH-1:0] rd_data_o;
  reg wr_en_i;
  reg [ADDR_W-1:0] wr_addr_i;
  reg [WIDTH-1:0] wr_data_i;
  wire mismatch;

  // Upsets of the write and bypass triplets, one copy bit at a time
  localparam UPSET_PERMILLE = 150;
  reg upsets_on;
  reg upset_request;
  integer upsets;

  // Model read data
  reg [WIDTH-1:0] model_rd_data;
  reg rd_data_known;
  integer collisions;
  integer read_after_write;

  tk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WIDTH),
      .USE_MACRO(USE_MACRO)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en_i   (rd_en_i),
      .rd_addr_i (rd_addr_i),
      .rd_data_o (rd_data_o),
      .wr_en_i   (wr_en_i),
      .wr_addr_i (wr_addr_i),
      .wr_data_i (wr_data_i),
      .mismatch_o(mismatch)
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
    end else if (KIND == KIND_MACRO) begin : g_flip_macro
      for (s = 0; s < SLICES; s = s + 1) begin : g_slice
        initial begin
          forever begin
            @(posedge flip_request);
            if (flip_bit / SLICE_W == s) begin
              dut.g_macro.g_slice[s].u_macro.mem[flip_address][flip_bit%SLICE_W] =
                  ~dut.g_macro.g_slice[s].u_macro.mem[flip_address][flip_bit%SLICE_W];
            end
          end
        end
      end

      // Flip one bit of one copy of the write or bypass triplet
      initial begin
        integer target;
        integer copy;
        integer bit_index;
        forever begin
          @(posedge upset_request);
          draw_below(2, target);
          draw_below(3, copy);
          if (target == 0) begin
            draw_below($bits(dut.g_macro.u_write.copy0_reg), bit_index);
            case (copy)
              0:
              dut.g_macro.u_write.copy0_reg[bit_index] = ~dut.g_macro.u_write.copy0_reg[bit_index];
              1:
              dut.g_macro.u_write.copy1_reg[bit_index] = ~dut.g_macro.u_write.copy1_reg[bit_index];
              default:
              dut.g_macro.u_write.copy2_reg[bit_index] = ~dut.g_macro.u_write.copy2_reg[bit_index];
            endcase
          end else begin
            case (copy)
              0: dut.g_macro.u_bypass.copy0_reg = ~dut.g_macro.u_bypass.copy0_reg;
              1: dut.g_macro.u_bypass.copy1_reg = ~dut.g_macro.u_bypass.copy1_reg;
              default: dut.g_macro.u_bypass.copy2_reg = ~dut.g_macro.u_bypass.copy2_reg;
            endcase
          end
        end
      end
    end
  endgenerate

  // Drive one cycle from a falling edge, step the model at the rising edge and check at the next
  // falling edge
  task automatic cycle(input read, input integer read_address, input write,
                       input integer write_address, input string where);
    reg [WIDTH-1:0] value;
    reg upset;
    integer roll;
    begin
      random_word(value);
      rd_en_i = read;
      rd_addr_i = read_address[ADDR_W-1:0];
      wr_en_i = write;
      wr_addr_i = write_address[ADDR_W-1:0];
      wr_data_i = value;

      // Upset a copy before the edge, which must flag exactly this cycle and change no read
      upset = 1'b0;
      if (upsets_on) begin
        draw_below(1000, roll);
        upset = roll < UPSET_PERMILLE;
      end
      if (upset) begin
        upset_request = 1'b1;
        #1;
        upset_request = 1'b0;
        upsets = upsets + 1;
      end
      #1;
      if (mismatch !== upset) begin
        fail($sformatf(
             "%0dx%0d M%0d %0s: mismatch %b with %0s upset",
             DEPTH,
             WIDTH,
             USE_MACRO,
             where,
             mismatch,
             upset ? "an" : "no"
             ));
      end

      @(posedge clk);
      if (read) begin
        model_rd_data = model_mem[read_address];
        rd_data_known = 1'b1;
        reads = reads + 1;
        if (write && read_address == write_address) begin
          collisions = collisions + 1;
        end
      end
      if (write) begin
        model_mem[write_address] = value;
        writes = writes + 1;
      end
      @(negedge clk);
      if (rd_data_known && rd_data_o !== model_rd_data) begin
        fail($sformatf(
             "%0dx%0d M%0d %0s at %0d: rd_data %h, model %h",
             DEPTH,
             WIDTH,
             USE_MACRO,
             where,
             read_address,
             rd_data_o,
             model_rd_data
             ));
      end
    end
  endtask

  integer k;
  integer roll;
  integer read_address;
  integer write_address;
  integer last_write_address;
  reg read;
  reg write;
  reg last_write;

  initial begin
    done = 1'b0;
    seed_random(SEED);
    reads = 0;
    writes = 0;
    collisions = 0;
    read_after_write = 0;
    rd_data_known = 1'b0;
    flip_request = 1'b0;
    upset_request = 1'b0;
    upsets_on = 1'b0;
    upsets = 0;
    rst_n = 1'b0;
    rd_en_i = 1'b0;
    rd_addr_i = {ADDR_W{1'b0}};
    wr_en_i = 1'b0;
    wr_addr_i = {ADDR_W{1'b0}};
    wr_data_i = {WIDTH{1'b0}};
    repeat (2) @(negedge clk);
    rst_n = 1'b1;

    // Write every word, since the memory starts unknown
    for (k = 0; k < DEPTH; k = k + 1) begin
      cycle(1'b0, 0, 1'b1, k, "initial write");
    end

    // Mix reads and writes, often meeting on one address or reading the word just written
    last_write = 1'b0;
    last_write_address = 0;
    upsets_on = KIND == KIND_MACRO;
    for (k = 0; k < RANDOM_CYCLES; k = k + 1) begin
      draw_below(100, roll);
      read = roll < 70;
      draw_below(100, roll);
      write = roll < 60;
      draw_below(DEPTH, write_address);
      draw_below(100, roll);
      if (roll < 30) begin
        read_address = write_address;
      end else if (roll < 55 && last_write) begin
        read_address = last_write_address;
        if (read) begin
          read_after_write = read_after_write + 1;
        end
      end else begin
        draw_below(DEPTH, read_address);
      end
      cycle(read, read_address, write, write_address, "random");
      last_write = write;
      last_write_address = write_address;
    end

    upsets_on = 1'b0;

    // Flip stored bits from outside after the writes have settled, and read them back
    cycle(1'b0, 0, 1'b0, 0, "settle");
    cycle(1'b0, 0, 1'b0, 0, "settle");
    for (k = 0; k < FLIPS; k = k + 1) begin
      flip_random_bit;
      cycle(1'b1, flip_address, 1'b0, 0, "read of a flipped bit");
    end

    $display(
        "  %0dx%0d USE_MACRO %0d kind %0d: %0d reads (%0d on the written address, %0d just after a write there), %0d writes, %0d stored bits flipped, %0d triplet copies upset",
        DEPTH, WIDTH, USE_MACRO, KIND, reads, collisions, read_after_write, writes, FLIPS, upsets);
    if (KIND == KIND_MACRO && upsets < RANDOM_CYCLES / 10) begin
      fail($sformatf("%0dx%0d M%0d: only %0d triplet upsets", DEPTH, WIDTH, USE_MACRO, upsets));
    end
    done = 1'b1;
  end

endmodule
