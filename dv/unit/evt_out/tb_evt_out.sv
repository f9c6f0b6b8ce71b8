// Event output unit testbench

`timescale 1ns / 1ps
`include "tk_defs.vh"

// Build with fewer engines and outputs to exercise the field padding
`ifndef TB_N_ENG
`define TB_N_ENG 16
`endif
`ifndef TB_N_OUT
`define TB_N_OUT 16
`endif

module tb_evt_out;

  localparam N_ENG = `TB_N_ENG;
  localparam N_OUT = `TB_N_OUT;
  localparam MAX_CYCLES = 400000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  reg acc_stb = 1'b0;
  reg [31:0] event_number = 32'h0;
  reg [47:0] time_tag = 48'h0;
  reg [N_ENG-1:0] fired = '0;
  reg [N_ENG-1:0] passed = '0;
  reg [N_OUT-1:0] neural = '0;
  reg [15:0] summary = 16'h0;
  reg [1:0] mode = 2'd0;
  reg [7:0] latency = 8'd192;
  reg tready = 1'b0;

  wire msg_room;
  wire tvalid;
  wire [31:0] tdata;
  wire tlast;
  wire heartbeat;
  wire queue_corrected;
  wire tmr_mismatch;

  always #5 clk = ~clk;

  tk_evt_out #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (local_rst),
      .acc_stb_i     (acc_stb),
      .event_number_i(event_number),
      .time_tag_i    (time_tag),
      .fired_i       (fired),
      .passed_i      (passed),
      .neural_i      (neural),
      .summary_i     (summary),
      .mode_i        (mode),
      .latency_i     (latency),
      .msg_room_o    (msg_room),
      .m_axis_tvalid (tvalid),
      .m_axis_tready (tready),
      .m_axis_tdata  (tdata),
      .m_axis_tlast  (tlast),
      .queue_corrected_o(queue_corrected),
      .heartbeat_o   (heartbeat),
      .tmr_mismatch_o(tmr_mismatch)
  );

  // Seeded generator
  longint unsigned rng = 64'h0F0E_0D0C_0B0A_0908;
  function automatic int unsigned rnd();
    rng ^= rng << 13;
    rng ^= rng >> 7;
    rng ^= rng << 17;
    return rng[31:0];
  endfunction
  function automatic int unsigned below(int unsigned n);
    return rnd() % n;
  endfunction
  function automatic bit chance(int unsigned permille);
    return below(1000) < permille;
  endfunction

  // CRC-32 as in zlib, bytewise, least significant byte of each word first
  function automatic bit [31:0] crc32_words(input bit [31:0] words[$]);
    bit [31:0] crc;
    crc = 32'hFFFF_FFFF;
    foreach (words[i]) begin
      for (int b = 0; b < 4; b++) begin
        crc ^= 32'(words[i][8*b+:8]);
        repeat (8) crc = crc[0] ? (crc >> 1) ^ 32'hEDB8_8320 : crc >> 1;
      end
    end
    return crc ^ 32'hFFFF_FFFF;
  endfunction

  // Accepted events in order, as the expected words 1 to 6
  typedef bit [31:0] words_t[6];
  words_t expected[$];

  // Word (1 to 6) of each queued message that holds a double-bit error, or 0
  int damaged[$];

  // Receiver state
  bit [31:0] received[$];
  bit retry_expected = 1'b0;
  bit cut_expected = 1'b0;
  int cut_words = 0;
  int messages = 0;
  int aborts = 0;
  int retries = 0;

  // Model state
  int cycle;
  int errors = 0;
  string test_name;
  int occupancy = 0;
  int last_accept = -10;
  bit room_prev = 1'b1;
  int last_beat = 0;
  int max_beat_gap = 0;
  int lrst_left = 0;
  int stall_left = 0;
  int ready_permille = 700;
  bit accepts_on = 1'b1;
  int accept_permille = 20;
  int resets = 0;
  bit lrst_prev = 1'b0;
  int last_reset = -1000;
  bit prev_valid = 1'b0;
  bit [31:0] prev_data;
  bit prev_last;
  int max_occupancy = 0;

  // Stuck sequencer and heartbeat
  int stuck_at = -1;
  bit stuck = 1'b0;
  int stuck_from = 0;
  int beat_low_cycles = 0;
  int stuck_recoveries = 0;
  int beat_check_from = 2;

  // Upsets: words flipped since their slot was last written, and the flips made
  bit dirty[4][6];
  int upset_permille = 0;
  int triplet_flips = 0;
  int mismatch_cycles = 0;
  int single_flips = 0;
  int double_flips = 0;
  int uncorr_messages = 0;

  // Corrected loads: flips of each stored word, those of the last cycle, and the pulses
  int word_flips[4][6];
  bit single_before[4][6];
  bit corrected_prev = 1'b0;
  int corrected_loads = 0;

  function automatic void fail(input string msg);
    errors++;
    if (errors < 20) $display("[%0d] ERROR %s", cycle, msg);
  endfunction

  // Check one received word, and report whether it completed a message
  function automatic bit receive_word(input bit [31:0] data, input bit last);
    bit [31:0] header;
    int position;
    position = received.size();
    if (cut_expected && position == cut_words) begin
      // The closing word of a cut message
      cut_expected = 1'b0;
      aborts++;
      if (!last) fail("closing word without TLAST");
      if (data !== (crc32_words(received) ^ 32'hFFFF_FFFF))
        fail($sformatf("abort word %h, expected %h", data, crc32_words(received) ^ 32'hFFFF_FFFF));
      received.delete();
      retry_expected = 1'b1;
      return 1'b0;
    end
    received.push_back(data);
    if (position < 7) begin
      if (last) fail($sformatf("TLAST on word %0d", position));
      return 1'b0;
    end
    if (!last) fail("no TLAST on word 7");
    if (expected.size() == 0) begin
      fail("message without an accepted event");
      received.delete();
      return 1'b1;
    end
    header = 32'hE510_0800 | (retry_expected ? 32'h2 : 32'h0);
    if (received[0] !== header) fail($sformatf("header %h, expected %h", received[0], header));
    for (int w = 1; w < 7; w++) begin
      bit [31:0] want;
      bit [31:0] mask;
      want = expected[0][w-1];
      mask = 32'hFFFF_FFFF;
      if (w == 6 && damaged[0] != 0) want[31] = 1'b1;
      if (w == damaged[0]) mask = w == 6 ? 32'h8000_0000 : 32'h0000_0000;
      if ((received[w] & mask) !== (want & mask))
        fail($sformatf("event %0d word %0d is %h, expected %h (mask %h)", messages, w, received[w],
                       want, mask));
    end
    if (damaged[0] != 0) uncorr_messages++;
    received.pop_back();
    if (data !== crc32_words(received))
      fail($sformatf("CRC %h, expected %h", data, crc32_words(received)));
    if (retry_expected) retries++;
    retry_expected = 1'b0;
    received.delete();
    void'(expected.pop_front());
    void'(damaged.pop_front());
    messages++;
    return 1'b1;
  endfunction

  // Flip one bit of one copy of a triplet
`define TB_FLIP(path, r) \
    case ((r) % 3) \
      0: path.copy0_reg = path.copy0_reg ^ (1 << (((r) / 3) % $bits(path.copy0_reg))); \
      1: path.copy1_reg = path.copy1_reg ^ (1 << (((r) / 3) % $bits(path.copy1_reg))); \
      default: path.copy2_reg = path.copy2_reg ^ (1 << (((r) / 3) % $bits(path.copy2_reg))); \
    endcase

  localparam CODE_W = 39;

  // Flip bits of stored word w (1 to 6) of a slot
  task automatic flip_word(int slot, int w, int b0, int b1);
    logic [6*CODE_W-1:0] record;
    record = dut.slot_reg[slot];
    record[(w-1)*CODE_W+b0] = ~record[(w-1)*CODE_W+b0];
    if (b1 >= 0) record[(w-1)*CODE_W+b1] = ~record[(w-1)*CODE_W+b1];
    dut.slot_reg[slot] = record;
    dirty[slot][w-1] = 1'b1;
    word_flips[slot][w-1] += (b1 >= 0) ? 2 : 1;
  endtask

  // One upset: a triplet copy, one bit of a clean stored word, or two bits of a clean word of a
  // queued message that is not being sent
  task automatic upset();
    int kind;
    int unsigned r;
    int slot;
    int w;
    int b0;
    int b1;
    kind = int'(below(12));
    r = rnd();
    if (kind < 7) begin
      case (kind)
        0: `TB_FLIP(dut.u_queue_ptrs, r)
        1: `TB_FLIP(dut.u_progress, r)
        2: `TB_FLIP(dut.u_sequencer, r)
        3: `TB_FLIP(dut.u_beat, r)
        4: `TB_FLIP(dut.u_data, r)
        5: `TB_FLIP(dut.u_crc_run, r)
        default: `TB_FLIP(dut.u_uncorr, r)
      endcase
      triplet_flips++;
      return;
    end
    slot = int'(below(4));
    w = 1 + int'(below(6));
    b0 = int'(below(CODE_W));
    b1 = (b0 + 1 + int'(below(CODE_W - 1))) % CODE_W;
    if (kind < 11) begin
      if (!dirty[slot][w-1]) begin
        flip_word(slot, w, b0, -1);
        single_flips++;
      end
      return;
    end
    if (expected.size() >= 2) begin
      int j;
      j = 1 + int'(below(expected.size() - 1));
      slot = (int'(dut.rd_ptr) + j) % 4;
      if (damaged[j] == 0) begin
        for (int k = 0; k < 6; k++) if (dirty[slot][k]) return;
        flip_word(slot, w, b0, b1);
        damaged[j] = w;
        double_flips++;
      end
    end
  endtask

  task automatic step();
    int n;
    bit done;
    bit room_expected;
    @(posedge clk);
    #1;
    if (cycle == 0) rst_n = 1'b1;
    n = cycle;
    if (n >= MAX_CYCLES - 4) begin
      $display("FAIL %s: cycle budget exceeded", test_name);
      $fatal(1);
    end

    // Local reset of the unit
    // Space resets as the watchdog does, by the reset and its settle time at least
    if (test_name == "evt_out_reset" && lrst_left == 0 && n - last_reset > 16 + 128 && chance(
            5
        )) begin
      lrst_left  = 16;
      last_reset = n;
      resets++;
    end
    // Place a nonzero word index between messages into every copy, then reset the unit.
    // The output register is empty then, so the checker's CRC word rule is not broken.
    if (stuck_at >= 0 && n >= stuck_at && !stuck && dut.in_progress == 1'b0 && !tvalid) begin
      dut.u_sequencer.copy0_reg = 3'd5;
      dut.u_sequencer.copy1_reg = 3'd5;
      dut.u_sequencer.copy2_reg = 3'd5;
      stuck = 1'b1;
      stuck_from = n;
      stuck_at = -1;
      beat_low_cycles = 0;
      $display("[%0d] word index 5 deposited between messages", n);
    end
    if (stuck && beat_low_cycles >= 600 && lrst_left == 0) begin
      lrst_left  = 16;
      last_reset = n;
      resets++;
      $display("[%0d] beat low for %0d cycles, starting the local reset", n, beat_low_cycles);
    end
    local_rst = lrst_left != 0;
    // The watchdog restarts its timer after a reset, so gaps are measured from there
    if (local_rst) last_beat = n;
    if (lrst_left) lrst_left--;

    // A word shown in this cycle was decoded in the last one, after its upsets and before these
    for (int s = 0; s < 4; s++) for (int k = 0; k < 6; k++) single_before[s][k] = word_flips[s][k] == 1;
    if (upset_permille != 0 && chance(upset_permille)) upset();

    // Ready policy: random, with long stretches held low
    if (stall_left == 0 && chance(1))
      stall_left = chance(100) ? 3000 + below(3000) : 20 + below(200);
    tready = stall_left == 0 && chance(ready_permille);
    if (stall_left) stall_left--;

    // The event number counts the previous cycle's accept
    if (acc_stb) event_number = event_number + 1;

    // Accept only when the room seen in the previous cycle allows it, as the trigger does
    acc_stb = accepts_on && room_prev && n - last_accept >= 2 && chance(accept_permille);
    time_tag = {16'(rnd()), rnd()};
    fired = N_ENG'(rnd());
    passed = fired & N_ENG'(rnd());
    neural = N_OUT'(rnd());
    summary = 16'(rnd()) & 16'h7FFF;
    mode = 2'(rnd());
    latency = 8'(96 + below(160));
    if (acc_stb) begin
      words_t w;
      last_accept = n;
      w[0] = event_number;
      w[1] = {16'h0000, time_tag[47:32]};
      w[2] = time_tag[31:0];
      w[3] = {16'(passed), 16'(fired)};
      w[4] = {summary, 16'(neural)};
      w[5] = {22'h0, mode, latency};
      expected.push_back(w);
      damaged.push_back(0);
    end

    #1;

    if (tmr_mismatch) mismatch_cycles++;
    if (dut.enqueue) begin
      for (int k = 0; k < 6; k++) dirty[dut.wr_ptr][k] = 1'b0;
      for (int k = 0; k < 6; k++) word_flips[dut.wr_ptr][k] = 0;
    end

    // Output stability until the handshake
    if (prev_valid && !tvalid) fail("TVALID fell before its handshake");
    if (prev_valid && (tdata !== prev_data || tlast !== prev_last))
      fail("TDATA or TLAST changed before the handshake");
    if (lrst_prev && tvalid && !prev_valid) fail("new word during the local reset");

    // A reset that finds a message partly sent must close it
    if (local_rst && lrst_left == 15) begin
      int words_sent;
      words_sent = received.size() + (tvalid ? 1 : 0);
      if (words_sent > 0 && words_sent < 8 && !cut_expected) begin
        cut_expected = 1'b1;
        cut_words = words_sent;
      end
    end

    // Count a stored word with one flip each time it enters the output register
    begin
      int position;
      bit expect_pulse;
      position = received.size();
      expect_pulse = tvalid && !prev_valid && !(cut_expected && position == cut_words) &&
          position >= 1 && position <= 6 && single_before[messages%4][position-1];
      if (corrected_prev !== expect_pulse)
        fail($sformatf("corrected load %b, model %b (message %0d word %0d)", corrected_prev,
                       expect_pulse, messages, position));
      if (expect_pulse) corrected_loads++;
      corrected_prev = queue_corrected;
    end

    // Receive
    done = 1'b0;
    if (tvalid && tready) done = receive_word(tdata, tlast);
    prev_valid = tvalid && !tready;
    lrst_prev = local_rst;
    prev_data = tdata;
    prev_last = tlast;

    // Room for the next cycle, from the slots held
    room_expected = occupancy + (acc_stb ? 1 : 0) - (done ? 1 : 0) < 4;
    if (msg_room !== room_expected)
      fail($sformatf(
           "msg_room %0d, expected %0d (occupancy %0d)", msg_room, room_expected, occupancy));
    occupancy = occupancy + (acc_stb ? 1 : 0) - (done ? 1 : 0);
    if (occupancy > max_occupancy) max_occupancy = occupancy;
    room_prev = msg_room;

    // Beat every cycle in a legal state, never while the index is stuck
    if (stuck && n >= stuck_from + 2) begin
      if (heartbeat !== 1'b0) fail("heartbeat with an illegal word index");
      else beat_low_cycles++;
      if (tvalid && !prev_valid && !local_rst && !lrst_prev) fail("new word with an illegal word index");
    end else if (!stuck && n >= beat_check_from && heartbeat !== 1'b1) begin
      fail("heartbeat missing in a legal state");
    end
    if (stuck && local_rst) begin
      stuck = 1'b0;
      stuck_recoveries++;
      beat_check_from = n + 2;
    end

    // Heartbeat spacing
    if (heartbeat) begin
      if (n - last_beat > max_beat_gap) max_beat_gap = n - last_beat;
      last_beat = n;
    end
    cycle++;
  endtask

  initial begin
    int seed;
    if (!$value$plusargs("test=%s", test_name)) test_name = "evt_out";
    if ($value$plusargs("seed=%d", seed)) rng = 64'(seed) * 64'h2545_F491_4F6C_DD1D + 3;

    // Check the reference CRC on the standard string
    begin
      bit [31:0] probe[$];
      probe.push_back(32'h3433_3231);
      probe.push_back(32'h3837_3635);
      if ((crc32_words(probe) !== 32'h9AE0_DAAF))
        fail($sformatf("reference CRC self-check %h", crc32_words(probe)));
    end

    cycle = 0;
    event_number = rnd();
    repeat (5) @(posedge clk);

    if (test_name == "evt_out_stuck") begin
      // Stick the sequencer three times in traffic, then drain
      for (int round = 0; round < 3; round++) begin
        stuck_at = cycle + 200 + below(2000);
        ready_permille = 800;
        accept_permille = 30;
        repeat (2000) step();
        // A long TREADY stall can delay the deposit, which waits for an empty output register
        while ((stuck || stuck_at >= 0) && cycle < MAX_CYCLES / 2) step();
        if (stuck || stuck_at >= 0) fail("the deposit or the local reset did not happen");
      end
      accepts_on = 1'b0;
      ready_permille = 1000;
      stall_left = 0;
      while (expected.size() != 0 && cycle < MAX_CYCLES - 100) step();
      repeat (50) step();
      $display("[%0d] messages %0d, recoveries %0d, max occupancy %0d", cycle, messages,
               stuck_recoveries, max_occupancy);
      if (stuck_recoveries != 3) fail("expected three recoveries from the stuck index");
      if (expected.size() != 0) fail($sformatf("%0d messages never arrived", expected.size()));
      if (max_occupancy != 4) fail("the queue never filled while stuck");
      if (errors == 0) begin
        $display("PASS %s", test_name);
        $finish;
      end else begin
        $display("FAIL %s: %0d mismatches", test_name, errors);
        $fatal(1);
      end
    end

    if (test_name == "evt_out_upset") upset_permille = 30;

    // Traffic with random ready, then stretches held low, then a burst that fills the queue
    ready_permille = 900;
    repeat (20000) step();
    ready_permille  = 300;
    accept_permille = 100;
    repeat (30000) step();
    ready_permille  = 1000;
    accept_permille = 500;
    repeat (20000) step();
    ready_permille  = 600;
    accept_permille = 50;
    repeat (30000) step();

    // Drain with ready high
    accepts_on = 1'b0;
    ready_permille = 1000;
    stall_left = 0;
    while (expected.size() != 0 && cycle < MAX_CYCLES - 100) step();
    repeat (50) step();

    $display(
        "[%0d] messages %0d, aborted %0d, resent %0d, local resets %0d, max occupancy %0d, heartbeat gap %0d",
        cycle, messages, aborts, retries, resets, max_occupancy, max_beat_gap);
    if (expected.size() != 0) fail($sformatf("%0d messages never arrived", expected.size()));
    if (max_occupancy != 4) fail("the queue never filled");
    if (max_beat_gap > 64) fail("heartbeat gap over 64 cycles");
    if (test_name == "evt_out_reset" && aborts < 5) fail("too few cut messages");
    if (test_name == "evt_out_upset") begin
      $display("[%0d] triplet flips %0d, mismatch cycles %0d, single flips %0d, double flips %0d, flagged messages %0d",
               cycle, triplet_flips, mismatch_cycles, single_flips, double_flips, uncorr_messages);
      if (mismatch_cycles != triplet_flips)
        fail($sformatf("%0d mismatch cycles for %0d triplet flips", mismatch_cycles, triplet_flips));
      if (single_flips < 100 || double_flips < 10 || uncorr_messages != double_flips)
        fail("too few stored word upsets, or a double-bit error without its flag");
      $display("[%0d] corrected word loads %0d, each matched by its pulse", cycle, corrected_loads);
      if (corrected_loads < 50) fail("too few corrected word loads");
    end else if (mismatch_cycles != 0) begin
      fail($sformatf("%0d mismatch cycles without an upset", mismatch_cycles));
    end
    if (errors == 0) begin
      $display("PASS %s", test_name);
      $finish;
    end else begin
      $display("FAIL %s: %0d mismatches", test_name, errors);
      $fatal(1);
    end
  end

  // Cycle watchdog
  initial begin
    #(64'(MAX_CYCLES) * 10 + 1000);
    $display("FAIL %s: watchdog", test_name);
    $fatal(1);
  end

endmodule
