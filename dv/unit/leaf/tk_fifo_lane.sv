// FIFO test lane

module tk_fifo_lane #(
    parameter WIDTH = 8,
    parameter DEPTH = 4,
    parameter TMR_PTRS = 0,
    parameter [31:0] SEED = 1,
    parameter RANDOM_CYCLES = 4000,
    parameter ILLEGAL = 0
) (
    input clk,
    output reg done
);

  `include "tb_common.svh"

  localparam LEVEL_W = $clog2(DEPTH + 1);

  reg rst_n;
  reg push_i;
  reg [WIDTH-1:0] push_data_i;
  reg pop_i;
  wire full_o;
  wire [WIDTH-1:0] pop_data_o;
  wire empty_o;
  wire [LEVEL_W-1:0] level_o;

  // Queue model
  reg [WIDTH-1:0] model_mem[0:DEPTH-1];
  integer model_head;
  integer model_count;
  integer pushes;
  integer pops;
  integer dropped;
  reg upsets_on;

  wire mismatch;

  tk_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH),
      .TMR_PTRS(TMR_PTRS)
  ) dut (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_i),
      .push_data_i(push_data_i),
      .full_o     (full_o),
      .pop_i      (pop_i),
      .pop_data_o (pop_data_o),
      .empty_o    (empty_o),
      .level_o    (level_o),
      .mismatch_o (mismatch)
  );

  // Upset the pointer and level copies from outside, at most one bit a cycle
  generate
    if (TMR_PTRS != 0) begin : g_upset
      reg [31:0] upset_state;
      integer upsets = 0;
      integer target;
      integer copy;
      integer bit_index;

      initial begin
        upset_state = SEED ^ 32'h5bd1_e995;
        forever begin
          @(negedge clk);
          upset_state = upset_state ^ (upset_state << 13);
          upset_state = upset_state ^ (upset_state >> 17);
          upset_state = upset_state ^ (upset_state << 5);
          if (upsets_on && upset_state[3:0] == 4'd0) begin
            #2;
            upsets = upsets + 1;
            target = upset_state[9:8] % 2'd3;
            copy = upset_state[13:12] % 2'd3;
            bit_index = {24'd0, upset_state[23:16]};
            case (target)
              0: begin
                bit_index = bit_index % $clog2(DEPTH);
                case (copy)
                  0:
                  dut.g_tmr.u_wr_ptr.copy0_reg[bit_index] = ~dut.g_tmr.u_wr_ptr.copy0_reg[bit_index];
                  1:
                  dut.g_tmr.u_wr_ptr.copy1_reg[bit_index] = ~dut.g_tmr.u_wr_ptr.copy1_reg[bit_index];
                  default:
                  dut.g_tmr.u_wr_ptr.copy2_reg[bit_index] = ~dut.g_tmr.u_wr_ptr.copy2_reg[bit_index];
                endcase
              end
              1: begin
                bit_index = bit_index % $clog2(DEPTH);
                case (copy)
                  0:
                  dut.g_tmr.u_rd_ptr.copy0_reg[bit_index] = ~dut.g_tmr.u_rd_ptr.copy0_reg[bit_index];
                  1:
                  dut.g_tmr.u_rd_ptr.copy1_reg[bit_index] = ~dut.g_tmr.u_rd_ptr.copy1_reg[bit_index];
                  default:
                  dut.g_tmr.u_rd_ptr.copy2_reg[bit_index] = ~dut.g_tmr.u_rd_ptr.copy2_reg[bit_index];
                endcase
              end
              default: begin
                bit_index = bit_index % LEVEL_W;
                case (copy)
                  0:
                  dut.g_tmr.u_level.copy0_reg[bit_index] = ~dut.g_tmr.u_level.copy0_reg[bit_index];
                  1:
                  dut.g_tmr.u_level.copy1_reg[bit_index] = ~dut.g_tmr.u_level.copy1_reg[bit_index];
                  default:
                  dut.g_tmr.u_level.copy2_reg[bit_index] = ~dut.g_tmr.u_level.copy2_reg[bit_index];
                endcase
              end
            endcase
          end
        end
      end

      // Count the cycles in which the copies disagree, one for each upset
      integer mismatches = 0;

      always @(posedge clk) begin
        if (mismatch) mismatches = mismatches + 1;
      end

      always @(negedge upsets_on) begin
        $display("  D%0d W%0d: %0d pointer and level upsets injected", DEPTH, WIDTH, upsets);
        if (mismatches != upsets) begin
          fail($sformatf("D%0d W%0d: %0d mismatch cycles for %0d upsets", DEPTH, WIDTH,
                         mismatches, upsets));
        end
      end
    end else begin : g_no_upset
      always @(posedge clk) begin
        if (mismatch) fail($sformatf("D%0d: mismatch flag on plain pointers", DEPTH));
      end
    end
  endgenerate

  // Compare the outputs with the model
  task automatic check(input string where);
    begin
      if (empty_o !== (model_count == 0) || full_o !== (model_count == DEPTH) ||
          level_o !== model_count[LEVEL_W-1:0]) begin
        fail($sformatf(
             "D%0d T%0d %0s: empty %b full %b level %0d, model level %0d",
             DEPTH,
             TMR_PTRS,
             where,
             empty_o,
             full_o,
             level_o,
             model_count
             ));
      end else if (model_count != 0 && pop_data_o !== model_mem[model_head]) begin
        fail($sformatf(
             "D%0d T%0d %0s: head %h, model %h",
             DEPTH,
             TMR_PTRS,
             where,
             pop_data_o,
             model_mem[model_head]
             ));
      end
    end
  endtask

  // Step the model at the rising edge
  task automatic model_edge;
    reg do_push;
    reg do_pop;
    begin
      if (!rst_n) begin
        model_head  = 0;
        model_count = 0;
      end else begin
        do_pop  = pop_i && model_count != 0;
        do_push = push_i && (model_count != DEPTH || do_pop);
        if (push_i && !do_push) begin
          dropped = dropped + 1;
        end
        if (do_pop) begin
          model_head = (model_head + 1) % DEPTH;
          model_count = model_count - 1;
          pops = pops + 1;
        end
        if (do_push) begin
          model_mem[(model_head+model_count)%DEPTH] = push_data_i;
          model_count = model_count + 1;
          pushes = pushes + 1;
        end
      end
    end
  endtask

  // Drive one cycle from a falling edge, step the model at the rising edge and check at the next
  // falling edge
  task automatic cycle(input push, input pop, input string where);
    reg [1023:0] wide;
    begin
      push_i = push;
      pop_i  = pop;
      draw_wide(wide);
      push_data_i = wide[WIDTH-1:0];
      @(posedge clk);
      model_edge();
      @(negedge clk);
      check(where);
    end
  endtask

  // Keep a random request legal unless this lane tests the illegal ones
  task automatic legal_cycle(input push, input pop, input string where);
    reg push_ok;
    reg pop_ok;
    begin
      pop_ok  = pop && (ILLEGAL != 0 || model_count != 0);
      push_ok = push && (ILLEGAL != 0 || model_count != DEPTH || pop_ok);
      cycle(push_ok, pop_ok, where);
    end
  endtask

  integer step;
  integer regime;
  integer push_chance;
  integer pop_chance;
  integer k;
  integer roll;
  reg push_draw;
  reg pop_draw;

  initial begin
    done = 1'b0;
    upsets_on = 1'b0;
    seed_random(SEED);
    pushes = 0;
    pops = 0;
    dropped = 0;
    model_head = 0;
    model_count = 0;
    rst_n = 1'b0;
    push_i = 1'b0;
    pop_i = 1'b0;
    push_data_i = {WIDTH{1'b0}};
    @(negedge clk);

    // Reset with requests pending, which reset must ignore
    repeat (2) cycle(1'b0, 1'b0, "reset");
    repeat (3) cycle(1'b1, 1'b1, "reset with requests");
    rst_n = 1'b1;
    upsets_on = 1'b1;

    // Push as the first access after reset, then fill
    for (k = 0; k < DEPTH; k = k + 1) begin
      cycle(1'b1, 1'b0, "fill");
    end
    cycle(1'b0, 1'b0, "full");
    if (full_o !== 1'b1) begin
      fail($sformatf("D%0d T%0d: not full after %0d pushes", DEPTH, TMR_PTRS, DEPTH));
    end

    // Push and pop together while full
    for (k = 0; k < 2 * DEPTH; k = k + 1) begin
      cycle(1'b1, 1'b1, "push and pop while full");
    end

    // Try the illegal requests when this lane allows them
    if (ILLEGAL != 0) begin
      cycle(1'b1, 1'b0, "push while full");
    end

    // Drain, then push and pop together at one entry
    for (k = 0; k < DEPTH; k = k + 1) begin
      cycle(1'b0, 1'b1, "drain");
    end
    cycle(1'b0, 1'b0, "empty");
    if (empty_o !== 1'b1) begin
      fail($sformatf("D%0d T%0d: not empty after draining", DEPTH, TMR_PTRS));
    end
    if (ILLEGAL != 0) begin
      cycle(1'b0, 1'b1, "pop while empty");
      cycle(1'b1, 1'b1, "push and pop while empty");
      cycle(1'b0, 1'b1, "pop the one entry");
    end
    cycle(1'b1, 1'b0, "one entry");
    for (k = 0; k < 2 * DEPTH; k = k + 1) begin
      cycle(1'b1, 1'b1, "push and pop at one entry");
    end

    // Run random traffic in regimes from draining to filling
    for (step = 0; step < RANDOM_CYCLES; step = step + 1) begin
      if (step % 200 == 0) begin
        draw_below(5, regime);
        push_chance = 10 + 20 * regime;
        pop_chance  = 90 - 20 * regime;
      end
      draw_below(100, roll);
      push_draw = roll < push_chance;
      draw_below(100, roll);
      pop_draw = roll < pop_chance;
      if (step % 1000 == 777) begin
        rst_n = 1'b0;
        cycle(push_draw, pop_draw, "reset in traffic");
        rst_n = 1'b1;
        legal_cycle(1'b1, 1'b1, "first cycle after reset");
      end else begin
        legal_cycle(push_draw, pop_draw, "random");
      end
    end
    cycle(1'b0, 1'b0, "end");
    upsets_on = 1'b0;

    $display("  D%0d W%0d TMR_PTRS %0d: %0d pushes, %0d pops, %0d dropped", DEPTH, WIDTH, TMR_PTRS,
             pushes, pops, dropped);
    done = 1'b1;
  end

endmodule
