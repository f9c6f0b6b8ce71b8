// Log FIFO test lane

module tk_log_fifo_lane #(
    parameter WIDTH = 56,
    parameter DEPTH = 32,
    parameter [31:0] SEED = 1,
    parameter RANDOM_CYCLES = 20000
) (
    input clk,
    output reg done
);

  `include "tb_common.svh"
  `include "tk_secded_width.vh"

  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam ENTRIES = (DEPTH < 5) ? DEPTH : 5;
  localparam CODE_W = WIDTH + tk_secded_chk_w(WIDTH);

  reg rst_n;
  reg push_i;
  reg [WIDTH-1:0] push_data_i;
  reg pop_i;
  wire full_o;
  wire [WIDTH-1:0] pop_data_o;
  wire pop_corrected_o;
  wire pop_uncorr_o;
  wire empty_o;
  wire [LEVEL_W-1:0] level_o;
  wire scrub_corrected_o;
  wire mismatch;

  tk_log_fifo #(
      .WIDTH(WIDTH),
      .DEPTH(DEPTH)
  ) dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .push_i           (push_i),
      .push_data_i      (push_data_i),
      .full_o           (full_o),
      .pop_i            (pop_i),
      .pop_data_o       (pop_data_o),
      .pop_corrected_o  (pop_corrected_o),
      .pop_uncorr_o     (pop_uncorr_o),
      .empty_o          (empty_o),
      .level_o          (level_o),
      .scrub_corrected_o(scrub_corrected_o),
      .mismatch_o       (mismatch)
  );

  // Model of the slots: the entry written, the bits flipped since, and the queue order
  reg [WIDTH-1:0] slot_data[0:DEPTH-1];
  reg [CODE_W-1:0] slot_flips[0:DEPTH-1];
  integer model_rd;
  integer model_wr;
  integer model_level;
  integer cycle;

  // Walk model: what the walk read in the last cycle
  integer last_slot;
  reg last_held;
  reg last_single;
  reg last_pushed;

  // Head register model: the flips of the word that the head register holds
  reg [CODE_W-1:0] head_flips;

  // Counts
  integer scrubs;
  integer scrubs_seen;
  integer blocked_by_push;
  integer scrub_with_pop;
  integer flips_made;
  integer uncorr_pops;
  integer corrected_pops;

  function automatic integer ones(input [CODE_W-1:0] value);
    integer k;
    begin
      ones = 0;
      for (k = 0; k < CODE_W; k = k + 1) begin
        ones = ones + value[k];
      end
    end
  endfunction

  // Flip one stored bit of a slot, in the DUT and in the model
  task automatic flip(input integer slot, input integer position);
    reg [CODE_W-1:0] bit_mask;
    begin
      bit_mask = {{(CODE_W - 1) {1'b0}}, 1'b1} << position;
      dut.mem[slot] = dut.mem[slot] ^ bit_mask;
      slot_flips[slot] = slot_flips[slot] ^ bit_mask;
      flips_made = flips_made + 1;
    end
  endtask

  // Run one cycle: drive the inputs at the falling edge, check the outputs and step the model
  task automatic step(input reg push, input reg [WIDTH-1:0] data, input reg pop);
    integer slot;
    reg held;
    reg single;
    reg model_pop;
    reg model_push;
    reg expect_scrub;
    integer next_rd;
    reg [CODE_W-1:0] next_head_flips;
    begin
      push_i = push;
      push_data_i = data;
      pop_i = pop;
      #1;

      // Predict this cycle
      model_pop = pop && model_level > 0;
      model_push = push && (model_level < DEPTH || model_pop);
      slot = cycle % DEPTH;
      held = ((slot - model_rd + DEPTH) % DEPTH) < model_level;
      single = ones(slot_flips[slot]) == 1;
      expect_scrub = last_held && last_single && !last_pushed && !model_push;

      // Check the outputs
      if (level_o !== model_level[LEVEL_W-1:0]) begin
        fail($sformatf("cycle %0d: level %0d, model %0d", cycle, level_o, model_level));
      end
      if (empty_o !== (model_level == 0) || full_o !== (model_level == DEPTH)) begin
        fail($sformatf(
             "cycle %0d: empty %b full %b at model level %0d", cycle, empty_o, full_o, model_level
             ));
      end
      if (scrub_corrected_o !== expect_scrub) begin
        fail($sformatf(
             "cycle %0d: write-back %b, model %b (slot %0d)",
             cycle,
             scrub_corrected_o,
             expect_scrub,
             last_slot
             ));
      end
      if (model_level > 0) begin
        if (ones(head_flips) <= 1) begin
          if (pop_data_o !== slot_data[model_rd] || pop_uncorr_o !== 1'b0) begin
            fail($sformatf(
                 "cycle %0d: head %h uncorr %b, model %h",
                 cycle,
                 pop_data_o,
                 pop_uncorr_o,
                 slot_data[model_rd]
                 ));
          end
          if (pop_corrected_o !== (ones(head_flips) == 1)) begin
            fail($sformatf(
                 "cycle %0d: head corrected %b, model flips %0d",
                 cycle,
                 pop_corrected_o,
                 ones(
                     head_flips
                 )
                 ));
          end
        end else if (pop_uncorr_o !== 1'b1) begin
          fail($sformatf("cycle %0d: head with two flips not flagged", cycle));
        end
        if (model_pop) begin
          corrected_pops = corrected_pops + (ones(head_flips) == 1);
          uncorr_pops = uncorr_pops + (ones(head_flips) == 2);
        end
      end
      if (mismatch !== 1'b0) begin
        fail($sformatf("cycle %0d: pointer triplet mismatch without an upset", cycle));
      end

      // Note the meetings
      if (last_held && last_single && (last_pushed || model_push)) begin
        blocked_by_push = blocked_by_push + 1;
      end
      if (expect_scrub && model_pop) begin
        scrub_with_pop = scrub_with_pop + 1;
      end
      if (scrub_corrected_o === 1'b1) begin
        scrubs_seen = scrubs_seen + 1;
      end

      // The head register takes the next head word before this cycle's writes
      next_rd = model_pop ? (model_rd + 1) % DEPTH : model_rd;
      next_head_flips = (model_push && next_rd == model_wr) ? {CODE_W{1'b0}} : slot_flips[next_rd];

      // Apply the writes at the clock edge
      @(posedge clk);
      if (expect_scrub) begin
        slot_flips[last_slot] = {CODE_W{1'b0}};
        scrubs = scrubs + 1;
      end
      if (model_push) begin
        slot_data[model_wr] = data;
        slot_flips[model_wr] = {CODE_W{1'b0}};
        model_wr = (model_wr + 1) % DEPTH;
      end
      if (model_pop) begin
        model_rd = (model_rd + 1) % DEPTH;
      end
      model_level = model_level + (model_push ? 1 : 0) - (model_pop ? 1 : 0);
      head_flips = next_head_flips;
      last_slot = slot;
      last_held = held;
      last_single = single;
      last_pushed = model_push;
      cycle = cycle + 1;
      @(negedge clk);
    end
  endtask

  task automatic idle(input integer cycles);
    integer k;
    begin
      for (k = 0; k < cycles; k = k + 1) begin
        step(1'b0, {WIDTH{1'b0}}, 1'b0);
      end
    end
  endtask

  function automatic [WIDTH-1:0] entry_value(input integer index);
    reg [63:0] wide;
    begin
      wide = {32'h5A00_0000 | index, 32'h9E37_79B1 * index};
      entry_value = wide[WIDTH-1:0];
    end
  endfunction

  // Two upsets in one entry, more than one walk apart, must both be corrected
  task automatic test_two_upsets();
    integer k;
    integer slot;
    integer scrubs_before;
    begin
      $display("  two upsets in one entry, %0d cycles apart", 2 * DEPTH + 3);
      for (k = 0; k < ENTRIES; k = k + 1) begin
        step(1'b1, entry_value(k), 1'b0);
      end
      idle(3);
      slot = (model_rd + 2) % DEPTH;
      scrubs_before = scrubs;
      flip(slot, 3);
      idle(2 * DEPTH + 3);
      flip(slot, WIDTH - 2);
      idle(2 * DEPTH + 3);
      if (scrubs - scrubs_before != 2) begin
        fail($sformatf("two upsets: %0d write-backs, expected 2", scrubs - scrubs_before));
      end
      // Two upsets within one walk are the residual limit, and the entry then reads flagged
      slot = (model_rd + ENTRIES - 1) % DEPTH;
      flip(slot, 0);
      flip(slot, 5);
      idle(2 * DEPTH);
      for (k = 0; k < ENTRIES; k = k + 1) begin
        if (k == ENTRIES - 1) begin
          if (pop_uncorr_o !== 1'b1) fail("two upsets within one walk: entry not flagged");
        end else if (pop_data_o !== entry_value(k) || pop_uncorr_o !== 1'b0) begin
          fail($sformatf(
               "two upsets: entry %0d reads %h uncorr %b, wrote %h",
               k,
               pop_data_o,
               pop_uncorr_o,
               entry_value(
                   k
               )
               ));
        end
        step(1'b0, {WIDTH{1'b0}}, 1'b1);
        idle(1);
      end
    end
  endtask

  // A push in the read or write-back cycle of a corrected slot drops that write-back
  task automatic test_push_meets_scrub();
    integer slot;
    integer scrubs_before;
    integer k;
    begin
      $display("  a push meeting a write-back, then a pop meeting one");
      for (k = 0; k < 3; k = k + 1) begin
        step(1'b1, entry_value(100 + k), 1'b0);
      end
      slot = model_rd;
      while (cycle % DEPTH != slot) idle(1);
      flip(slot, 1);
      scrubs_before = scrubs;
      step(1'b0, {WIDTH{1'b0}}, 1'b0);
      step(1'b1, entry_value(103), 1'b0);
      if (scrubs != scrubs_before) fail("push meeting a write-back: write-back not dropped");
      idle(DEPTH + 2);
      if (scrubs != scrubs_before + 1)
        fail("push meeting a write-back: no write-back a walk later");

      // Pop the entry in its own write-back cycle
      slot = model_rd;
      while (cycle % DEPTH != slot) idle(1);
      flip(slot, 7);
      step(1'b0, {WIDTH{1'b0}}, 1'b0);
      scrubs_before = scrubs;
      step(1'b0, {WIDTH{1'b0}}, 1'b1);
      if (scrubs != scrubs_before + 1) fail("pop meeting a write-back: write-back not counted");
      while (model_level > 0) step(1'b0, {WIDTH{1'b0}}, 1'b1);
    end
  endtask

  // Random pushes, pops and upsets, never more than two flips in one slot
  task automatic test_random();
    integer k;
    integer roll;
    integer slot;
    integer position;
    reg [31:0] value;
    reg [63:0] wide;
    reg push;
    reg pop;
    integer phase_len;
    integer push_rate;
    integer pop_rate;
    begin
      $display("  %0d random cycles of traffic and upsets", RANDOM_CYCLES);
      push_rate = 30;
      pop_rate  = 30;
      phase_len = 0;
      for (k = 0; k < RANDOM_CYCLES; k = k + 1) begin
        if (phase_len == 0) begin
          draw_below(400, phase_len);
          phase_len = phase_len + 50;
          draw_below(5, roll);
          case (roll)
            0: begin
              push_rate = 0;
              pop_rate  = 0;
            end
            1: begin
              push_rate = 60;
              pop_rate  = 10;
            end
            2: begin
              push_rate = 10;
              pop_rate  = 60;
            end
            3: begin
              push_rate = 3;
              pop_rate  = 3;
            end
            default: begin
              push_rate = 40;
              pop_rate  = 40;
            end
          endcase
        end
        phase_len = phase_len - 1;
        draw_below(100, roll);
        push = roll < push_rate;
        draw_below(100, roll);
        pop = roll < pop_rate && model_level > 0;
        draw_below(40, roll);
        if (roll == 0) begin
          draw_below(DEPTH, slot);
          draw_below(CODE_W, position);
          if (ones(slot_flips[slot]) < 2) flip(slot, position);
        end
        draw(value);
        wide = {value, ~value};
        step(push, wide[WIDTH-1:0], pop);
      end
      while (model_level > 0) step(1'b0, {WIDTH{1'b0}}, 1'b1);
      idle(2 * DEPTH);
    end
  endtask

  initial begin
    integer k;
    done = 1'b0;
    seed_random(SEED);
    rst_n = 1'b0;
    push_i = 1'b0;
    pop_i = 1'b0;
    push_data_i = {WIDTH{1'b0}};
    model_rd = 0;
    model_wr = 0;
    model_level = 0;
    cycle = 0;
    last_slot = 0;
    last_held = 1'b0;
    last_single = 1'b0;
    last_pushed = 1'b0;
    head_flips = {CODE_W{1'b0}};
    scrubs = 0;
    scrubs_seen = 0;
    blocked_by_push = 0;
    scrub_with_pop = 0;
    flips_made = 0;
    uncorr_pops = 0;
    corrected_pops = 0;
    for (k = 0; k < DEPTH; k = k + 1) begin
      slot_data[k]  = {WIDTH{1'b0}};
      slot_flips[k] = {CODE_W{1'b0}};
    end
    repeat (3) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;

    test_two_upsets();
    test_push_meets_scrub();
    test_random();

    $display(
        "  lane %0d x %0d: %0d flips, %0d write-backs, %0d blocked by a push, %0d beside a pop",
        DEPTH, WIDTH, flips_made, scrubs, blocked_by_push, scrub_with_pop);
    $display("  lane %0d x %0d: %0d pops read corrected, %0d uncorrectable", DEPTH, WIDTH,
             corrected_pops, uncorr_pops);
    if (scrubs_seen != scrubs) begin
      fail($sformatf("%0d write-backs seen, model %0d", scrubs_seen, scrubs));
    end
    if (blocked_by_push == 0 || scrub_with_pop == 0 || uncorr_pops == 0 || corrected_pops == 0) begin
      fail("the random run missed a push or pop meeting a write-back, or a flagged pop");
    end
    done = 1'b1;
  end

endmodule
