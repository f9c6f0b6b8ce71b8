// Upset count unit test

`timescale 1ns / 1ps

module tk_upset_count_tb;

  localparam int N_GROUPS = 12;
  localparam int OWN_GROUP = 11;
  localparam int CNT_W = 16;
  localparam int CYCLES = 150000;

  logic clk;
  logic rst_n = 1'b0;
  logic [N_GROUPS-1:0] mismatch = '0;
  wire [N_GROUPS*CNT_W-1:0] count;

  tk_upset_count #(
      .N_GROUPS (N_GROUPS),
      .OWN_GROUP(OWN_GROUP)
  ) u_dut (
      .clk       (clk),
      .rst_n     (rst_n),
      .mismatch_i(mismatch),
      .count_o   (count)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model
  bit [N_GROUPS-1:0] m_seen;
  int m_count[N_GROUPS];
  bit flipped;

  longint cycle;
  int errors;
  string first_error;
  string test_name;
  int seed;
  int flip_permille;
  int flips_seen;
  int flips_count;
  int wraps;

  task automatic fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Advance the model over one cycle with the inputs and flips of that cycle
  task automatic model_step();
    if (!rst_n) begin
      m_seen = '0;
      for (int g = 0; g < N_GROUPS; g++) m_count[g] = 0;
      return;
    end
    for (int g = 0; g < N_GROUPS; g++) begin
      if (m_seen[g]) begin
        m_count[g] = (m_count[g] + 1) % (1 << CNT_W);
        if (m_count[g] == 0) wraps++;
      end
    end
    m_seen = mismatch;
    if (flipped) m_seen[OWN_GROUP] = 1'b1;
  endtask

  task automatic check_outputs();
    if (!rst_n) return;
    if (u_dut.seen !== m_seen) fail($sformatf("seen %b, model %b", u_dut.seen, m_seen));
    for (int g = 0; g < N_GROUPS; g++) begin
      if (int'(count[g*CNT_W+:CNT_W]) != m_count[g])
        fail($sformatf("group %0d count %0d, model %0d", g, count[g*CNT_W+:CNT_W], m_count[g]));
    end
  endtask

  // Flip one bit of one copy of the flag triplet or of a count triplet other than avoid
  task automatic flip(int avoid, output int g);
    int b;
    int c;
    g = $urandom % (N_GROUPS + 1);
    if (g == avoid) g = (g + 1) % (N_GROUPS + 1);
    c = $urandom % 3;
    if (g == N_GROUPS) begin
      b = $urandom % N_GROUPS;
      case (c)
        0: u_dut.u_seen.copy0_reg[b] = ~u_dut.u_seen.copy0_reg[b];
        1: u_dut.u_seen.copy1_reg[b] = ~u_dut.u_seen.copy1_reg[b];
        default: u_dut.u_seen.copy2_reg[b] = ~u_dut.u_seen.copy2_reg[b];
      endcase
      flips_seen++;
    end else begin
      b = $urandom % CNT_W;
      flip_count(g, b, c);
      flips_count++;
    end
    flipped = 1'b1;
  endtask

  // Flip one copy bit of the count of group g
`define TK_FLIP_COUNT(G) \
    G: case (c) \
      0: u_dut.g_group[G].u_count.u_count.copy0_reg[b] = ~u_dut.g_group[G].u_count.u_count.copy0_reg[b]; \
      1: u_dut.g_group[G].u_count.u_count.copy1_reg[b] = ~u_dut.g_group[G].u_count.u_count.copy1_reg[b]; \
      default: u_dut.g_group[G].u_count.u_count.copy2_reg[b] = ~u_dut.g_group[G].u_count.u_count.copy2_reg[b]; \
    endcase

  task automatic flip_count(int g, int b, int c);
    case (g)
      `TK_FLIP_COUNT(0)
      `TK_FLIP_COUNT(1)
      `TK_FLIP_COUNT(2)
      `TK_FLIP_COUNT(3)
      `TK_FLIP_COUNT(4)
      `TK_FLIP_COUNT(5)
      `TK_FLIP_COUNT(6)
      `TK_FLIP_COUNT(7)
      `TK_FLIP_COUNT(8)
      `TK_FLIP_COUNT(9)
      `TK_FLIP_COUNT(10)
      `TK_FLIP_COUNT(11)
      default: fail($sformatf("no count triplet for group %0d", g));
    endcase
  endtask

  task automatic step(int mismatch_permille);
    int first;
    int second;
    @(posedge clk);
    model_step();
    if (rst_n) cycle++;
    @(negedge clk);
    for (int g = 0; g < N_GROUPS; g++) mismatch[g] = ($urandom % 1000) < mismatch_permille;
    flipped = 1'b0;
    if (rst_n && ($urandom % 1000) < flip_permille) begin
      flip(-1, first);
      // Two flips in one cycle count once in the own group
      if (($urandom % 8) == 0) flip(first, second);
    end
    #1;
    check_outputs();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tk_upset_count";
    void'($urandom(seed));
    $display("tk_upset_count: seed %0d", seed);
    errors = 0;
    cycle = 0;
    flips_seen = 0;
    flips_count = 0;
    wraps = 0;
    flip_permille = 0;
    flipped = 1'b0;

    // Reset from random state
    rst_n = 1'b0;
    repeat (4) step(500);
    rst_n = 1'b1;

    $display("phase 1: group flags only, every group counts its own cycles");
    repeat (2000) step(300);

    $display("phase 2: flips into the flag and count copies beside the flags");
    flip_permille = 50;
    repeat (CYCLES) step(450);
    $display("  %0d flag flips, %0d count flips, %0d wraps, own group count %0d",
             flips_seen, flips_count, wraps, m_count[OWN_GROUP]);
    if (flips_seen < 100 || flips_count < 1000) fail("too few flips");
    if (wraps < N_GROUPS) fail("the counts did not wrap");

    $display("phase 3: global reset in mid-traffic, then quiet inputs");
    rst_n = 1'b0;
    repeat (2) step(500);
    flip_permille = 0;
    step(0);
    rst_n = 1'b1;
    repeat (200) step(0);
    for (int g = 0; g < N_GROUPS; g++) begin
      if (count[g*CNT_W+:CNT_W] != '0) fail($sformatf("group %0d counts after reset", g));
    end

    $display("checked %0d cycles", cycle);
    if (errors == 0) $display("PASS %s", test_name);
    else $display("FAIL %s: %0d errors, first: %s", test_name, errors, first_error);
    $finish;
  end

  final begin
    if (errors != 0) $fatal(1);
  end

endmodule
