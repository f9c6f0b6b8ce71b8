// Voted synchronizer testbench

module tk_sync_vote_tb;

  localparam WATCHDOG_CYCLES = 20000;
  localparam CYCLES = 6000;
  localparam HISTORY = 4;
  localparam COPIES = 3;
  localparam STAGES = 2;
  localparam MIN_LANDED = 50;
  localparam [7:0] RESET8 = 8'h3c;

  reg clk;
  reg rst_n;
  reg [7:0] async_i;
  wire sync1_o;
  wire [7:0] sync8_o;
  string test_name;

  `include "tb_common.svh"

  initial clk = 1'b0;
  always #5 clk = ~clk;

  tk_sync_vote u_vote1 (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i[0]),
      .sync_o (sync1_o)
  );

  tk_sync_vote #(
      .WIDTH(8),
      .RESET_VALUE(RESET8)
  ) u_vote8 (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(async_i),
      .sync_o (sync8_o)
  );

  // Sample history: entry 0 is the value sampled at the latest edge
  reg [7:0] input_history[0:HISTORY-1];
  reg reset_history[0:HISTORY-1];
  integer edges;
  integer k;

  always @(posedge clk) begin
    for (k = HISTORY - 1; k > 0; k = k - 1) begin
      input_history[k] <= input_history[k-1];
      reset_history[k] <= reset_history[k-1];
    end
    input_history[0] <= async_i;
    reset_history[0] <= rst_n;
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

  // Flip one flop of one copy in both instances, at least three cycles after the last flip so
  // that each upset has left the copy before the next one
  integer flip_copy;
  integer flip_stage;
  integer flip_bit;
  integer flip_gap;
  integer flip_draw;
  integer flip_cycle;
  integer flips_done[0:COPIES*STAGES-1];

  task automatic flip_one(input integer copy, input integer stage, input integer bit_index);
    case (copy * STAGES + stage)
      0: begin
        u_vote8.g_copy[0].u_sync.meta_reg[bit_index] = ~u_vote8.g_copy[0].u_sync.meta_reg[bit_index];
        u_vote1.g_copy[0].u_sync.meta_reg[0] = ~u_vote1.g_copy[0].u_sync.meta_reg[0];
      end
      1: begin
        u_vote8.g_copy[0].u_sync.sync_reg[bit_index] = ~u_vote8.g_copy[0].u_sync.sync_reg[bit_index];
        u_vote1.g_copy[0].u_sync.sync_reg[0] = ~u_vote1.g_copy[0].u_sync.sync_reg[0];
      end
      2: begin
        u_vote8.g_copy[1].u_sync.meta_reg[bit_index] = ~u_vote8.g_copy[1].u_sync.meta_reg[bit_index];
        u_vote1.g_copy[1].u_sync.meta_reg[0] = ~u_vote1.g_copy[1].u_sync.meta_reg[0];
      end
      3: begin
        u_vote8.g_copy[1].u_sync.sync_reg[bit_index] = ~u_vote8.g_copy[1].u_sync.sync_reg[bit_index];
        u_vote1.g_copy[1].u_sync.sync_reg[0] = ~u_vote1.g_copy[1].u_sync.sync_reg[0];
      end
      4: begin
        u_vote8.g_copy[2].u_sync.meta_reg[bit_index] = ~u_vote8.g_copy[2].u_sync.meta_reg[bit_index];
        u_vote1.g_copy[2].u_sync.meta_reg[0] = ~u_vote1.g_copy[2].u_sync.meta_reg[0];
      end
      default: begin
        u_vote8.g_copy[2].u_sync.sync_reg[bit_index] = ~u_vote8.g_copy[2].u_sync.sync_reg[bit_index];
        u_vote1.g_copy[2].u_sync.sync_reg[0] = ~u_vote1.g_copy[2].u_sync.sync_reg[0];
      end
    endcase
  endtask

  initial begin
    flip_gap = 0;
    flip_cycle = -1;
    flip_copy = -1;
    flip_stage = -1;
    for (k = 0; k < COPIES * STAGES; k = k + 1) flips_done[k] = 0;
    forever begin
      @(posedge clk);
      #1;
      flip_gap = flip_gap + 1;
      draw_below(3, flip_draw);
      if (edges >= 3 && flip_gap >= 3 && flip_draw == 0) begin
        draw_below(COPIES, flip_copy);
        draw_below(STAGES, flip_stage);
        draw_below(8, flip_bit);
        flip_one(flip_copy, flip_stage, flip_bit);
        flips_done[flip_copy*STAGES+flip_stage] = flips_done[flip_copy*STAGES+flip_stage] + 1;
        flip_cycle = edges;
        flip_gap = 0;
      end
    end
  end

  // Copy outputs of the wide instance
  wire [7:0] copy8[0:COPIES-1];

  assign copy8[0] = u_vote8.g_copy[0].u_sync.sync_o;
  assign copy8[1] = u_vote8.g_copy[1].u_sync.sync_o;
  assign copy8[2] = u_vote8.g_copy[2].u_sync.sync_o;

  // Check every cycle: the vote is exact, and the flipped copy shows the upset where it must,
  // which proves that the flip reached a flop the vote reads
  reg [7:0] expected8;
  reg expected1;
  reg [7:0] flipped_mask;
  integer checks;
  integer landed[0:COPIES*STAGES-1];
  integer wrong_copies;
  integer c;

  initial begin
    checks = 0;
    for (c = 0; c < COPIES * STAGES; c = c + 1) landed[c] = 0;
    forever begin
      @(negedge clk);
      if (edges >= 3) begin
        if (!reset_history[0] || !reset_history[1]) begin
          expected8 = RESET8;
          expected1 = 1'b0;
        end else begin
          expected8 = input_history[1];
          expected1 = input_history[1][0];
        end
        if (sync8_o !== expected8 || sync1_o !== expected1) begin
          fail($sformatf(
               "vote: outputs %h %b, expected %h %b", sync8_o, sync1_o, expected8, expected1));
        end
        checks = checks + 1;

        // Count the copies that differ, at most the one flipped
        wrong_copies = 0;
        for (c = 0; c < COPIES; c = c + 1) begin
          if (copy8[c] !== expected8) wrong_copies = wrong_copies + 1;
        end
        if (wrong_copies > 1) fail($sformatf("%0d copies differ after one flip", wrong_copies));

        // A sync flop flip shows in its cycle, a meta flop flip one edge later unless reset
        flipped_mask = 8'h01 << flip_bit;
        if (flip_stage == 1 && flip_cycle == edges) begin
          if ((copy8[flip_copy] ^ expected8) == flipped_mask) begin
            landed[flip_copy*STAGES+1] = landed[flip_copy*STAGES+1] + 1;
          end else begin
            fail($sformatf("sync flop flip of copy %0d bit %0d not seen", flip_copy, flip_bit));
          end
        end
        if (flip_stage == 0 && flip_cycle == edges - 1 && reset_history[0]) begin
          if ((copy8[flip_copy] ^ expected8) == flipped_mask) begin
            landed[flip_copy*STAGES] = landed[flip_copy*STAGES] + 1;
          end else begin
            fail($sformatf("meta flop flip of copy %0d bit %0d not seen", flip_copy, flip_bit));
          end
        end
      end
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
      test_name = "tk_sync_vote_tb";
    end
    $display("%0s: voted synchronizer latency with flips of every synchronizer flop", test_name);
    seed_random(32'h7e1);
    edges = 0;
    rst_n = 1'b0;

    // Hold the reset, then release it off the clock edges
    repeat (5) @(posedge clk);
    #3;
    rst_n = 1'b1;

    // Pulse the reset at random points, each held for 4 to 11 cycles
    for (step = 0; step < CYCLES; step = step + 1) begin
      @(posedge clk);
      draw_below(400, hold);
      if (hold == 0) begin
        draw_below(8, hold);
        draw_below(9, offset);
        #(offset + 1);
        rst_n = 1'b0;
        repeat (hold + 4) @(posedge clk);
        draw_below(9, offset);
        #(offset + 1);
        rst_n = 1'b1;
        repeat (4) @(posedge clk);
      end
    end

    $display("  %0d cycles checked", checks);
    for (c = 0; c < COPIES * STAGES; c = c + 1) begin
      $display("  copy %0d %0s flop: %0d flips, %0d seen at the copy output", c / STAGES,
               (c % STAGES == 0) ? "first" : "second", flips_done[c], landed[c]);
      if (landed[c] < MIN_LANDED) fail($sformatf("too few flips seen in flop group %0d", c));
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
