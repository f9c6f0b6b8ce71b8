// Corrected memory error count unit test

`timescale 1ns / 1ps

module tk_ecc_count_tb;

  localparam int N_STORES = 5;
  localparam int CNT_W = 16;
  localparam int PULSE_W = 7;
  localparam int CYCLES = 150000;

  logic clk;
  logic rst_n = 1'b0;
  logic queue = 1'b0;
  logic [2:0] rate = 3'b000;
  logic flight = 1'b0;
  logic fault = 1'b0;
  logic masklog = 1'b0;
  wire [CNT_W-1:0] count[N_STORES];
  wire mismatch;

  tk_ecc_count u_dut (
      .clk            (clk),
      .rst_n          (rst_n),
      .queue_i        (queue),
      .rate_i         (rate),
      .flight_i       (flight),
      .fault_i        (fault),
      .masklog_i      (masklog),
      .queue_count_o  (count[0]),
      .rate_count_o   (count[1]),
      .flight_count_o (count[2]),
      .fault_count_o  (count[3]),
      .masklog_count_o(count[4]),
      .mismatch_o     (mismatch)
  );

  initial begin
    clk = 1'b0;
    forever #5 clk = ~clk;
  end

  // Reference model: a pulse in cycle c is counted in the value of cycle c + 2
  int m_pending[N_STORES];
  int m_count[N_STORES];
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
  int mismatch_cycles;

  task automatic fail(string msg);
    errors++;
    if (errors == 1) first_error = msg;
    if (errors <= 10) $display("ERROR cycle %0d: %s", cycle, msg);
  endtask

  // Advance the model over one cycle with the pulses of that cycle
  task automatic model_step();
    if (!rst_n) begin
      for (int s = 0; s < N_STORES; s++) begin
        m_pending[s] = 0;
        m_count[s] = 0;
      end
      return;
    end
    for (int s = 0; s < N_STORES; s++) begin
      m_count[s] = (m_count[s] + m_pending[s]) % (1 << CNT_W);
      if (m_pending[s] != 0 && m_count[s] < m_pending[s]) wraps++;
    end
    m_pending[0] = int'(queue);
    m_pending[1] = $countones(rate);
    m_pending[2] = int'(flight);
    m_pending[3] = int'(fault);
    m_pending[4] = int'(masklog);
  endtask

  // Compare the counts every cycle, and the mismatch flag with the cycles of the flips
  task automatic check_outputs();
    if (!rst_n) return;
    for (int s = 0; s < N_STORES; s++) begin
      if (int'(count[s]) != m_count[s])
        fail($sformatf("store %0d count %0d, model %0d", s, count[s], m_count[s]));
    end
    if (mismatch) mismatch_cycles++;
    if (mismatch !== flipped) fail($sformatf("mismatch %b, expected %b", mismatch, flipped));
  endtask

  // Flip one copy bit of the count of store s
`define TK_FLIP_COUNT(S, NAME) \
    S: case (c) \
      0: u_dut.NAME.u_count.copy0_reg[b] = ~u_dut.NAME.u_count.copy0_reg[b]; \
      1: u_dut.NAME.u_count.copy1_reg[b] = ~u_dut.NAME.u_count.copy1_reg[b]; \
      default: u_dut.NAME.u_count.copy2_reg[b] = ~u_dut.NAME.u_count.copy2_reg[b]; \
    endcase

  task automatic flip_count(int s, int b, int c);
    case (s)
      `TK_FLIP_COUNT(0, u_queue)
      `TK_FLIP_COUNT(1, u_rate)
      `TK_FLIP_COUNT(2, u_flight)
      `TK_FLIP_COUNT(3, u_fault)
      `TK_FLIP_COUNT(4, u_masklog)
      default: fail($sformatf("no count triplet for store %0d", s));
    endcase
  endtask

  // Flip one bit of one copy of the pulse triplet or of a count triplet
  task automatic flip();
    int s;
    int b;
    int c;
    s = $urandom % (N_STORES + 1);
    c = $urandom % 3;
    if (s == N_STORES) begin
      b = $urandom % PULSE_W;
      case (c)
        0: u_dut.u_seen.copy0_reg[b] = ~u_dut.u_seen.copy0_reg[b];
        1: u_dut.u_seen.copy1_reg[b] = ~u_dut.u_seen.copy1_reg[b];
        default: u_dut.u_seen.copy2_reg[b] = ~u_dut.u_seen.copy2_reg[b];
      endcase
      flips_seen++;
    end else begin
      b = $urandom % CNT_W;
      flip_count(s, b, c);
      flips_count++;
    end
    flipped = 1'b1;
  endtask

  task automatic step(int pulse_permille);
    @(posedge clk);
    model_step();
    if (rst_n) cycle++;
    @(negedge clk);
    queue = ($urandom % 1000) < pulse_permille;
    for (int w = 0; w < 3; w++) rate[w] = ($urandom % 1000) < pulse_permille;
    flight = ($urandom % 1000) < pulse_permille;
    fault = ($urandom % 1000) < pulse_permille;
    masklog = ($urandom % 1000) < pulse_permille;
    flipped = 1'b0;
    if (rst_n && ($urandom % 1000) < flip_permille) flip();
    #1;
    check_outputs();
  endtask

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    if (!$value$plusargs("name=%s", test_name)) test_name = "tk_ecc_count";
    void'($urandom(seed));
    $display("tk_ecc_count: seed %0d", seed);
    errors = 0;
    cycle = 0;
    flips_seen = 0;
    flips_count = 0;
    wraps = 0;
    mismatch_cycles = 0;
    flip_permille = 0;
    flipped = 1'b0;

    // Reset from random state
    rst_n = 1'b0;
    repeat (4) step(500);
    rst_n = 1'b1;

    $display("phase 1: pulses of every store, no flips");
    repeat (2000) step(300);

    $display("phase 2: flips into the pulse and count copies beside the pulses");
    flip_permille = 50;
    repeat (CYCLES) step(500);
    $display("  %0d pulse flips, %0d count flips, %0d mismatch cycles, %0d wraps", flips_seen,
             flips_count, mismatch_cycles, wraps);
    if (flips_seen < 500 || flips_count < 2500) fail("too few flips");
    if (mismatch_cycles != flips_seen + flips_count) fail("mismatch cycles differ from the flips");
    if (wraps < N_STORES) fail("the counts did not wrap");

    $display("phase 3: global reset in mid-traffic, then quiet inputs");
    rst_n = 1'b0;
    repeat (2) step(500);
    flip_permille = 0;
    step(0);
    rst_n = 1'b1;
    repeat (200) step(0);
    for (int s = 0; s < N_STORES; s++) begin
      if (count[s] != '0) fail($sformatf("store %0d counts after reset", s));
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
