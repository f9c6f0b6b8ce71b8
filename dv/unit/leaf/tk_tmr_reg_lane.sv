// Triplicated register test lane

module tk_tmr_reg_lane #(
    parameter WIDTH = 1,
    parameter [WIDTH-1:0] RESET_VALUE = 0,
    parameter [31:0] SEED = 1,
    parameter RANDOM_CYCLES = 2000
) (
    input clk,
    output reg done
);

  `include "tb_common.svh"

  reg rst_n;
  reg load_i;
  reg [WIDTH-1:0] d_i;
  wire [WIDTH-1:0] q_o;
  wire mismatch_o;

  // Model copies
  reg [WIDTH-1:0] model0;
  reg [WIDTH-1:0] model1;
  reg [WIDTH-1:0] model2;

  tk_tmr_reg #(
      .WIDTH(WIDTH),
      .RESET_VALUE(RESET_VALUE)
  ) dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (load_i),
      .d_i       (d_i),
      .q_o       (q_o),
      .mismatch_o(mismatch_o)
  );

  function [WIDTH-1:0] majority(input [WIDTH-1:0] a, input [WIDTH-1:0] b, input [WIDTH-1:0] c);
    majority = (a & b) | (a & c) | (b & c);
  endfunction

  task automatic random_word(output [WIDTH-1:0] value);
    reg [1023:0] wide;
    begin
      draw_wide(wide);
      value = wide[WIDTH-1:0];
    end
  endtask

  // Flip one bit of one copy from outside, as an upset would
  task automatic upset(input integer copy, input integer bit_index);
    begin
      case (copy)
        0: begin
          dut.copy0_reg[bit_index] = ~dut.copy0_reg[bit_index];
          model0[bit_index] = ~model0[bit_index];
        end
        1: begin
          dut.copy1_reg[bit_index] = ~dut.copy1_reg[bit_index];
          model1[bit_index] = ~model1[bit_index];
        end
        default: begin
          dut.copy2_reg[bit_index] = ~dut.copy2_reg[bit_index];
          model2[bit_index] = ~model2[bit_index];
        end
      endcase
    end
  endtask

  // Compare the copies, the vote and the flag with the model
  task automatic check(input string where);
    reg [WIDTH-1:0] vote;
    reg differ;
    begin
      vote   = majority(model0, model1, model2);
      differ = model0 != model1 || model0 != model2;
      if (dut.copy0_reg !== model0 || dut.copy1_reg !== model1 || dut.copy2_reg !== model2) begin
        fail($sformatf(
             "W%0d %0s: copies %h %h %h, model %h %h %h",
             WIDTH,
             where,
             dut.copy0_reg,
             dut.copy1_reg,
             dut.copy2_reg,
             model0,
             model1,
             model2
             ));
      end
      if (q_o !== vote) begin
        fail($sformatf("W%0d %0s: q_o %h, expected %h", WIDTH, where, q_o, vote));
      end
      if (mismatch_o !== differ) begin
        fail($sformatf("W%0d %0s: mismatch_o %b, expected %b", WIDTH, where, mismatch_o, differ));
      end
    end
  endtask

  // Apply one edge to the model
  task automatic model_edge;
    reg [WIDTH-1:0] next;
    begin
      if (!rst_n) begin
        next = RESET_VALUE;
      end else if (load_i) begin
        next = d_i;
      end else begin
        next = majority(model0, model1, model2);
      end
      model0 = next;
      model1 = next;
      model2 = next;
    end
  endtask

  // Drive at the falling edge, step the model at the rising edge
  task automatic cycle;
    begin
      @(posedge clk);
      model_edge();
      #1;
      check("after edge");
      @(negedge clk);
    end
  endtask

  integer copy;
  integer bit_index;
  integer load_kind;
  integer step;
  integer flips;
  integer k;
  integer pick;
  reg [WIDTH-1:0] value;
  reg [WIDTH-1:0] touched;

  initial begin
    done = 1'b0;
    seed_random(SEED);
    rst_n  = 1'b0;
    load_i = 1'b1;
    random_word(value);
    d_i = value;

    // Reset with a load pending, which reset must win
    @(negedge clk);
    repeat (4) cycle();
    rst_n  = 1'b1;
    load_i = 1'b0;
    if (q_o !== RESET_VALUE) begin
      fail($sformatf("W%0d: q_o %h after reset, expected %h", WIDTH, q_o, RESET_VALUE));
    end

    // Upset every bit of every copy, with and without a load on the repairing edge
    for (copy = 0; copy < 3; copy = copy + 1) begin
      for (bit_index = 0; bit_index < WIDTH; bit_index = bit_index + 1) begin
        for (load_kind = 0; load_kind < 2; load_kind = load_kind + 1) begin
          load_i = 1'b1;
          random_word(value);
          d_i = value;
          cycle();
          load_i = 1'b0;
          #1;
          upset(copy, bit_index);
          #1;
          check("after upset");
          if (mismatch_o !== 1'b1) begin
            fail($sformatf("W%0d copy %0d bit %0d: upset not flagged", WIDTH, copy, bit_index));
          end
          if (q_o !== value) begin
            fail($sformatf("W%0d copy %0d bit %0d: vote lost the value", WIDTH, copy, bit_index));
          end
          load_i = load_kind[0];
          random_word(d_i);
          cycle();
          if (mismatch_o !== 1'b0) begin
            fail($sformatf(
                 "W%0d copy %0d bit %0d: upset not cleared by one edge", WIDTH, copy, bit_index));
          end
          if (load_kind == 0 && q_o !== value) begin
            fail($sformatf(
                 "W%0d copy %0d bit %0d: refresh changed the value", WIDTH, copy, bit_index));
          end
          load_i = 1'b0;
          cycle();
        end
      end
    end
    $display("  W%0d: %0d single upsets corrected", WIDTH, 6 * WIDTH);

    // Run random loads with up to one upset per bit between edges
    for (step = 0; step < RANDOM_CYCLES; step = step + 1) begin
      draw_below(2, k);
      load_i = k[0];
      random_word(d_i);
      draw_below(4, flips);
      touched = {WIDTH{1'b0}};
      #1;
      for (k = 0; k < flips; k = k + 1) begin
        draw_below(WIDTH, bit_index);
        draw_below(3, pick);
        if (!touched[bit_index]) begin
          touched[bit_index] = 1'b1;
          upset(pick, bit_index);
        end
      end
      #1;
      check("random upsets");
      if (step % 500 == 250) begin
        rst_n = 1'b0;
        cycle();
        rst_n = 1'b1;
      end else begin
        cycle();
      end
    end
    $display("  W%0d: %0d random cycles done", WIDTH, RANDOM_CYCLES);
    done = 1'b1;
  end

endmodule
