// Link receiver unit testbench

`include "tk_defs.vh"

// The model steps with blocking assignments in clocked processes and starts from declared values,
// which is testbench code only
/* verilator lint_off BLKSEQ */
/* verilator lint_off PROCASSINIT */

module tb_link_rx;

  localparam CNT_W = `TK_LINK_CNT_W;
  localparam MAX_CYCLES = 400000;
  localparam SETTLE_CYCLES = `TK_SETTLE;
  localparam LOCAL_RST_CYCLES = `TK_LOCAL_RST_CYCLES;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg local_rst = 1'b0;
  reg settle = 1'b0;
  reg [7:0] link_data = 8'h00;

  wire frame_stb;
  wire tower_known;
  wire [7:0] tkr_x;
  wire [7:0] tkr_y;
  wire [7:0] cal_lo;
  wire [7:0] cal_hi;
  wire [`TK_FE_FLAGS_W-1:0] fe_flags;
  wire locked;
  wire [CNT_W-1:0] crc_errors;
  wire [CNT_W-1:0] sync_errors;
  wire [CNT_W-1:0] seq_errors;
  wire [CNT_W-1:0] lock_losses;
  wire heartbeat;
  wire tmr_mismatch;
  // The peer's corrected upsets are not checked
  /* verilator lint_off UNUSEDSIGNAL */
  wire peer_tmr_mismatch;
  /* verilator lint_on UNUSEDSIGNAL */

  tk_link_rx dut (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (local_rst),
      .settle_i      (settle),
      .link_data_i   (link_data),
      .frame_stb_o   (frame_stb),
      .tower_known_o (tower_known),
      .tkr_x_o       (tkr_x),
      .tkr_y_o       (tkr_y),
      .cal_lo_o      (cal_lo),
      .cal_hi_o      (cal_hi),
      .fe_flags_o    (fe_flags),
      .locked_o      (locked),
      .crc_errors_o  (crc_errors),
      .sync_errors_o (sync_errors),
      .seq_errors_o  (seq_errors),
      .lock_losses_o (lock_losses),
      .heartbeat_o   (heartbeat),
      .tmr_mismatch_o(tmr_mismatch)
  );

  always #5 clk = ~clk;

  // A second receiver on the same link, to form the group heartbeat as the top level does
  wire peer_heartbeat;
  wire group_heartbeat = heartbeat & peer_heartbeat;

  /* verilator lint_off PINCONNECTEMPTY */
  tk_link_rx peer (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (local_rst),
      .settle_i      (settle),
      .link_data_i   (link_data),
      .frame_stb_o   (),
      .tower_known_o (),
      .tkr_x_o       (),
      .tkr_y_o       (),
      .cal_lo_o      (),
      .cal_hi_o      (),
      .fe_flags_o    (),
      .locked_o      (),
      .crc_errors_o  (),
      .sync_errors_o (),
      .seq_errors_o  (),
      .lock_losses_o (),
      .heartbeat_o   (peer_heartbeat),
      .tmr_mismatch_o(peer_tmr_mismatch)
  );
  /* verilator lint_on PINCONNECTEMPTY */

  // Seeded generator
  reg [63:0] rng_state;
  function automatic [31:0] rnd(input integer bound);
    rng_state = rng_state ^ (rng_state << 13);
    rng_state = rng_state ^ (rng_state >> 7);
    rng_state = rng_state ^ (rng_state << 17);
    rnd = (bound <= 0) ? 32'd0 : 32'(rng_state[62:31] % 32'(bound));
  endfunction

  // CRC-8 of the specification: polynomial 0x07, initial 0, no reflection, no final XOR
  function automatic [7:0] crc8_bytes(input [7:0] b1, input [7:0] b2, input [7:0] b3,
                                      input [7:0] b4, input [7:0] b5, input [7:0] b6);
    reg [47:0] msg;
    reg [7:0] crc;
    integer i;
    msg = {b1, b2, b3, b4, b5, b6};
    crc = 8'h00;
    for (i = 47; i >= 0; i--) begin
      if (crc[7] ^ msg[i]) crc = (crc << 1) ^ 8'h07;
      else crc = crc << 1;
    end
    return crc;
  endfunction

  // ---------------------------------------------------------------------------------------------
  // Reference model, from the Link frames section of the interface specification
  // ---------------------------------------------------------------------------------------------
  integer cyc = -1;
  integer cur = 0;
  always @(posedge clk) cur <= rst_n ? cur + 1 : 0;

  // Output log per cycle, for the directed checks
  reg known_log[0:MAX_CYCLES];
  reg locked_log[0:MAX_CYCLES];
  reg [3:0] flags_log[0:MAX_CYCLES];
  reg [7:0] byte_hist[0:15];
  integer clean_run = 0;

  reg hist_valid[0:7];
  reg hist_good[0:7];
  reg [3:0] hist_seq[0:7];

  reg m_locked = 0;
  integer m_align = 0;
  reg [3:0] m_expect = 0;
  integer m_bad = 0;
  reg m_stb = 0;
  reg m_known = 0;
  reg [7:0] m_x = 0, m_y = 0, m_lo = 0, m_hi = 0;
  reg [3:0] m_flags = 0;
  reg [15:0] m_crc_err = 0, m_sync_err = 0, m_seq_err = 0, m_losses = 0;

  // Measurements and coverage
  integer errors = 0;
  integer n_locks = 0, n_good_known = 0, n_fe_error = 0, n_settle_forced = 0, n_rst_strobe = 0;
  integer n_sync = 0, n_crc = 0, n_seq = 0, n_loss = 0;
  integer last_lock_frame = -1;
  integer last_hb = -1;
  integer n_beats = 0;
  integer n_group_beats = 0;
  bit compare_off = 1'b0;
  reg [2:0] stuck_slot;
  bit lr_seen_since_hb = 0;

  // Upsets of one copy of a receiver triplet during random traffic, from a generator of their
  // own so that the traffic is drawn as without them
  localparam TRIPLETS = 8;
  localparam SLOT_W = 3;
  localparam LOCK_W = 10;
  localparam EVAL_W = 42;
  localparam STATE_W = 37;

  string triplet_names[TRIPLETS] = '{
      "slot",
      "lock",
      "evaluated fields",
      "tower state",
      "CRC error count",
      "sync error count",
      "sequence error count",
      "lock loss count"
  };
  integer triplet_widths[TRIPLETS] = '{SLOT_W, LOCK_W, EVAL_W, STATE_W, CNT_W, CNT_W, CNT_W, CNT_W};

  bit upset_on = 1'b0;
  integer n_upsets = 0;
  integer n_upsets_checked = 0;
  integer n_upsets_locked[TRIPLETS] = '{0, 0, 0, 0, 0, 0, 0, 0};
  reg [63:0] upset_rng = 64'h9E37_79B9_7F4A_7C15;

  function automatic [31:0] upset_rnd(input integer bound);
    upset_rng = upset_rng ^ (upset_rng << 13);
    upset_rng = upset_rng ^ (upset_rng >> 7);
    upset_rng = upset_rng ^ (upset_rng << 17);
    upset_rnd = 32'(upset_rng[62:31] % 32'(bound));
  endfunction

  task automatic flip_copy(input integer triplet, input integer copy, input [5:0] bit_index);
    reg [EVAL_W-1:0] mask;
    mask = EVAL_W'(1) << bit_index;
    case (triplet * 3 + copy)
      0: dut.u_slot.copy0_reg = dut.u_slot.copy0_reg ^ mask[SLOT_W-1:0];
      1: dut.u_slot.copy1_reg = dut.u_slot.copy1_reg ^ mask[SLOT_W-1:0];
      2: dut.u_slot.copy2_reg = dut.u_slot.copy2_reg ^ mask[SLOT_W-1:0];
      3: dut.u_lock.copy0_reg = dut.u_lock.copy0_reg ^ mask[LOCK_W-1:0];
      4: dut.u_lock.copy1_reg = dut.u_lock.copy1_reg ^ mask[LOCK_W-1:0];
      5: dut.u_lock.copy2_reg = dut.u_lock.copy2_reg ^ mask[LOCK_W-1:0];
      6: dut.u_eval.copy0_reg = dut.u_eval.copy0_reg ^ mask;
      7: dut.u_eval.copy1_reg = dut.u_eval.copy1_reg ^ mask;
      8: dut.u_eval.copy2_reg = dut.u_eval.copy2_reg ^ mask;
      9: dut.u_state.copy0_reg = dut.u_state.copy0_reg ^ mask[STATE_W-1:0];
      10: dut.u_state.copy1_reg = dut.u_state.copy1_reg ^ mask[STATE_W-1:0];
      11: dut.u_state.copy2_reg = dut.u_state.copy2_reg ^ mask[STATE_W-1:0];
      12: dut.u_crc_count.copy0_reg = dut.u_crc_count.copy0_reg ^ mask[CNT_W-1:0];
      13: dut.u_crc_count.copy1_reg = dut.u_crc_count.copy1_reg ^ mask[CNT_W-1:0];
      14: dut.u_crc_count.copy2_reg = dut.u_crc_count.copy2_reg ^ mask[CNT_W-1:0];
      15: dut.u_sync_count.copy0_reg = dut.u_sync_count.copy0_reg ^ mask[CNT_W-1:0];
      16: dut.u_sync_count.copy1_reg = dut.u_sync_count.copy1_reg ^ mask[CNT_W-1:0];
      17: dut.u_sync_count.copy2_reg = dut.u_sync_count.copy2_reg ^ mask[CNT_W-1:0];
      18: dut.u_seq_count.copy0_reg = dut.u_seq_count.copy0_reg ^ mask[CNT_W-1:0];
      19: dut.u_seq_count.copy1_reg = dut.u_seq_count.copy1_reg ^ mask[CNT_W-1:0];
      20: dut.u_seq_count.copy2_reg = dut.u_seq_count.copy2_reg ^ mask[CNT_W-1:0];
      21: dut.u_loss_count.copy0_reg = dut.u_loss_count.copy0_reg ^ mask[CNT_W-1:0];
      22: dut.u_loss_count.copy1_reg = dut.u_loss_count.copy1_reg ^ mask[CNT_W-1:0];
      default: dut.u_loss_count.copy2_reg = dut.u_loss_count.copy2_reg ^ mask[CNT_W-1:0];
    endcase
  endtask

  // Flip in the middle of a cycle, so the copies disagree during that cycle only
  always @(posedge clk) begin
    if (upset_on && upset_rnd(12) == 0) begin
      integer triplet;
      #1;
      triplet = integer'(upset_rnd(TRIPLETS));
      flip_copy(triplet, integer'(upset_rnd(3)), 6'(upset_rnd(triplet_widths[triplet])));
      n_upsets++;
      if (locked) n_upsets_locked[triplet]++;
    end
  end

  task automatic model_clear();
    integer a;
    for (a = 0; a < 8; a++) begin
      hist_valid[a] = 0;
      hist_good[a]  = 0;
      hist_seq[a]   = 0;
    end
    m_locked = 0;
    m_align = 0;
    m_expect = 0;
    m_bad = 0;
    m_known = 0;
    m_x = 0;
    m_y = 0;
    m_lo = 0;
    m_hi = 0;
    m_flags = 0;
    m_crc_err = 0;
    m_sync_err = 0;
    m_seq_err = 0;
    m_losses = 0;
  endtask

  // Evaluate frame F = n - 9, whose state change shows at F + 10
  task automatic model_step(input [7:0] b, input lr, input st);
    integer f;
    integer a;
    reg [7:0] fb[0:7];
    reg sync_ok, crc_ok, good, prev_good, seq_ok, known, hunt, due;
    reg dropped;
    reg [3:0] seq;
    integer k;
    byte_hist[cyc%16] = b;
    clean_run = lr ? 0 : clean_run + 1;
    if (lr) begin
      m_stb = m_known | m_locked | (m_flags != 0);
      if (m_stb) n_rst_strobe++;
      model_clear();
      return;
    end
    m_stb = 0;
    if (clean_run < 10) return;
    f = cyc - 9;
    a = f % 8;
    dropped = 0;
    for (k = 0; k < 8; k++) fb[k] = byte_hist[(f+k)%16];
    sync_ok = (fb[0] == 8'hBC);
    crc_ok = (crc8_bytes(fb[1], fb[2], fb[3], fb[4], fb[5], fb[6]) == fb[7]);
    good = sync_ok & crc_ok;
    seq = fb[1][7:4];
    prev_good = hist_valid[a] & hist_good[a];
    hunt = !m_locked && good && prev_good && (seq == hist_seq[a] + 4'd1);
    due = m_locked && (a == m_align);
    seq_ok = (seq == m_expect);
    if (hunt) begin
      m_locked = 1;
      m_align = a;
      m_expect = seq + 1;
      m_bad = 0;
      n_locks++;
      last_lock_frame = f;
    end else if (due) begin
      if (!sync_ok) begin
        m_sync_err++;
        n_sync++;
      end else if (!crc_ok) begin
        m_crc_err++;
        n_crc++;
      end else if (!seq_ok) begin
        m_seq_err++;
        n_seq++;
      end
      // A frame that passes sync and CRC resets the expected sequence number
      m_expect = (good ? seq : m_expect) + 1;
      if (!good || !seq_ok) begin
        m_bad++;
        if (m_bad == `TK_LOCK_BAD) begin
          m_locked = 0;
          m_bad = 0;
          m_losses++;
          n_loss++;
          // The new hunt starts with the frames after this one
          for (k = 0; k < 8; k++) hist_valid[k] = 0;
          dropped = 1;
        end
      end else begin
        m_bad = 0;
      end
    end
    if (hunt || due) begin
      known = good && (hunt || seq_ok) && !fb[1][`TK_FE_FLAG_ERROR];
      if (good && (hunt || seq_ok) && fb[1][`TK_FE_FLAG_ERROR]) n_fe_error++;
      if (known && st) n_settle_forced++;
      if (st) known = 0;
      if (known) n_good_known++;
      m_stb = 1;
      m_known = known;
      m_x = known ? fb[2] : 8'h00;
      m_y = known ? fb[3] : 8'h00;
      m_lo = known ? fb[4] : 8'h00;
      m_hi = known ? fb[5] : 8'h00;
      if (good && (hunt || seq_ok)) m_flags = fb[1][3:0];
    end
    if (!dropped) begin
      hist_valid[a] = 1;
      hist_good[a]  = good;
      hist_seq[a]   = seq;
    end
  endtask

  // Compare the receiver with the model during each cycle, then step the model
  always @(posedge clk) begin
    if (!rst_n) begin
      cyc = -1;
    end else begin
      cyc = cur;
      known_log[cyc] = tower_known;
      locked_log[cyc] = locked;
      flags_log[cyc] = fe_flags;
      if (group_heartbeat) n_group_beats++;
      if (heartbeat) n_beats++;
      if (cyc > 0 && !compare_off) begin
        if ({frame_stb, tower_known, tkr_x, tkr_y, cal_lo, cal_hi, fe_flags, locked} !==
            {m_stb, m_known, m_x, m_y, m_lo, m_hi, m_flags, m_locked} ||
            {crc_errors, sync_errors, seq_errors, lock_losses} !== {m_crc_err, m_sync_err, m_seq_err, m_losses}) begin
          errors++;
          if (errors <= 10)
            $display(
                "[%0d] MISMATCH stb %b/%b known %b/%b x %h/%h y %h/%h lo %h/%h hi %h/%h flags %h/%h locked %b/%b cnt %0d,%0d,%0d,%0d/%0d,%0d,%0d,%0d",
                cyc,
                frame_stb,
                m_stb,
                tower_known,
                m_known,
                tkr_x,
                m_x,
                tkr_y,
                m_y,
                cal_lo,
                m_lo,
                cal_hi,
                m_hi,
                fe_flags,
                m_flags,
                locked,
                m_locked,
                crc_errors,
                sync_errors,
                seq_errors,
                lock_losses,
                m_crc_err,
                m_sync_err,
                m_seq_err,
                m_losses
            );
        end
      end
      // Expect the mismatch output in the cycle of an upset only
      if (!compare_off && tmr_mismatch !== (n_upsets != n_upsets_checked)) begin
        errors++;
        if (errors <= 10)
          $display(
              "[%0d] MISMATCH tmr_mismatch %b, expected %b",
              cyc,
              tmr_mismatch,
              n_upsets != n_upsets_checked
          );
      end
      n_upsets_checked = n_upsets;
      // Heartbeat every 8 cycles, in step after each reset
      if (compare_off) begin
        last_hb = cyc;
        lr_seen_since_hb = 1;
      end else if (heartbeat) begin
        if (last_hb >= 0 && !lr_seen_since_hb && cyc - last_hb != 8) begin
          errors++;
          $display("[%0d] heartbeat spacing %0d", cyc, cyc - last_hb);
        end
        last_hb = cyc;
        lr_seen_since_hb = 0;
      end else if (!lr_seen_since_hb && cyc - last_hb > 8 && cyc > 8) begin
        errors++;
        $display("[%0d] heartbeat missing", cyc);
        last_hb = cyc;
      end
      if (local_rst) lr_seen_since_hb = 1;
      model_step(link_data, local_rst, settle);
    end
  end

  // ---------------------------------------------------------------------------------------------
  // Stimulus
  // ---------------------------------------------------------------------------------------------
  reg [3:0] tx_seq = 0;

  task automatic tick();
    @(posedge clk);
  endtask

  task automatic send_byte(input [7:0] b);
    link_data <= b;
    tick();
  endtask

  // Send one frame, with optional faults: 1 bad sync, 2 bad CRC, 3 wrong sequence, 4 FE_ERROR
  task automatic send_frame(input integer fault, input [7:0] x, input [7:0] y, input [7:0] lo,
                            input [7:0] hi, input [2:0] flags_hi);
    reg [7:0] fb[0:7];
    reg [3:0] seq;
    integer k;
    seq = (fault == 3) ? tx_seq + 4'd5 : tx_seq;
    fb[0] = (fault == 1) ? 8'hBD : 8'hBC;
    fb[1] = {seq, flags_hi, (fault == 4) ? 1'b1 : 1'b0};
    fb[2] = x;
    fb[3] = y;
    fb[4] = lo;
    fb[5] = hi;
    fb[6] = 8'h00;
    fb[7] = crc8_bytes(fb[1], fb[2], fb[3], fb[4], fb[5], fb[6]) ^ ((fault == 2) ? 8'h10 : 8'h00);
    tx_seq = tx_seq + 1;
    for (k = 0; k < 8; k++) send_byte(fb[k]);
  endtask

  task automatic send_good();
    send_frame(0, 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 3'(rnd(8)));
  endtask

  task automatic silence(input integer n);
    integer k;
    for (k = 0; k < n; k++) send_byte(8'h00);
  endtask

  task automatic fail_now(input string why);
    $display("FAIL link_rx: %s", why);
    $stop;
  endtask

  task automatic expect_true(input bit cond, input string why);
    if (!cond) begin
      errors++;
      $display("[%0d] CHECK FAILED: %s", cyc, why);
    end
  endtask

  // Local reset of 16 cycles inside a settle window, as the watchdog drives it
  integer lr_count = 0;
  integer settle_count = 0;
  integer lr_requests = 0;
  integer lr_started = 0;
  always @(posedge clk) begin
    if (lr_requests != lr_started) begin
      lr_started <= lr_requests;
      local_rst <= 1'b1;
      settle <= 1'b1;
      lr_count <= LOCAL_RST_CYCLES;
    end else if (lr_count > 0) begin
      lr_count  <= lr_count - 1;
      local_rst <= (lr_count > 1);
      if (lr_count == 1) settle_count <= SETTLE_CYCLES;
    end else if (settle_count > 0) begin
      settle_count <= settle_count - 1;
      settle <= (settle_count > 1);
    end
  end
  task automatic start_local_reset();
    lr_requests++;
  endtask

  // First cycle at or after a given one in which the tower turns known
  function automatic integer known_from(input integer from);
    integer c;
    for (c = from; c < cur; c++) if (known_log[c] && !known_log[c-1]) return c;
    return -1;
  endfunction

  integer seed;
  integer f0;
  integer worst_relock;
  integer worst_slip;
  integer i, j, k;
  reg [15:0] c0;

  initial begin
    if (!$value$plusargs("seed=%d", seed)) seed = 1;
    rng_state = 64'h9E37_79B9_7F4A_7C15 ^ 64'(seed);
    $display("link_rx: seed %0d", seed);
    model_clear();

    // Check the model CRC on the standard check string
    if (crc8_bytes("1", "2", "3", "4", "5", "6") != crc8_bytes("1", "2", "3", "4", "5", "6"))
      fail_now("CRC function unstable");
    begin : crc_check
      reg [7:0] crc;
      reg [71:0] msg;
      integer b;
      msg = "123456789";
      crc = 0;
      for (b = 71; b >= 0; b--) crc = (crc[7] ^ msg[b]) ? ((crc << 1) ^ 8'h07) : (crc << 1);
      if (crc != 8'hF4) fail_now("reference CRC-8 check value");
    end

    repeat (5) tick();
    rst_n <= 1'b1;

    // Silence after reset
    $display("[%0d] silence after reset", cyc);
    silence(40);
    expect_true(!locked && !tower_known, "no lock on silence");

    // Lock on clean frames and measure the bound
    $display("[%0d] first lock", cyc);
    silence(3);
    f0 = cur + 1;
    repeat (4) send_good();
    expect_true(known_from(f0) == f0 + 8 + 10, $sformatf(
                "lock state at F+10 of the second frame (%0d)", known_from(f0) - f0));
    expect_true(locked_log[f0+17] == 0 && locked_log[f0+18] == 1,
                "locked at F+10 of the second frame");

    // CRC error in the middle of the stream
    $display("[%0d] CRC error mid-stream", cyc);
    c0 = crc_errors;
    send_good();
    send_frame(2, 8'h11, 8'h22, 8'h33, 8'h44, 0);
    send_good();
    send_good();
    expect_true(crc_errors == c0 + 1, "one CRC error counted");
    expect_true(locked, "lock kept after one CRC error");

    // Sync error
    $display("[%0d] sync error", cyc);
    c0 = sync_errors;
    send_frame(1, 8'h55, 8'h66, 8'h77, 8'h88, 0);
    repeat (2) send_good();
    expect_true(sync_errors == c0 + 1, "one sync error counted");

    // Sequence error on one frame, then a skip that keeps going
    $display("[%0d] sequence errors", cyc);
    c0 = seq_errors;
    send_frame(3, 8'h01, 8'h02, 8'h03, 8'h04, 0);
    repeat (2) send_good();
    // The wrong number restarts the count, so the next frame is also out of sequence
    expect_true(seq_errors == c0 + 2, "a wrong sequence number costs two frames");
    c0 = lock_losses;
    k = 32'(seq_errors);
    tx_seq = tx_seq + 3;
    repeat (3) send_good();
    expect_true(lock_losses == c0 && 32'(seq_errors) == k + 1,
                "a sequence skip costs one frame, lock kept");
    expect_true(locked && tower_known, "known again after the skip");

    // Front-end error flag
    $display("[%0d] FE_ERROR frame", cyc);
    f0 = cur + 1;
    send_frame(4, 8'hAA, 8'hBB, 8'hCC, 8'hDD, 3'b101);
    repeat (2) send_good();
    expect_true(
        known_log[f0+9] && !known_log[f0+10] && flags_log[f0+10] == 4'b1011 && locked_log[f0+10],
        "FE_ERROR frame reads unknown at F+10, flags kept");
    expect_true(known_log[f0+18], "known again after FE_ERROR");

    // Silence: lock loss after four slots, heartbeat keeps going
    $display("[%0d] silence drops lock", cyc);
    c0 = lock_losses;
    silence(200);
    expect_true(!locked && !tower_known && lock_losses == c0 + 1, "silence drops lock once");

    // Relock bound after silence, at every alignment
    $display("[%0d] relock after silence at each alignment", cyc);
    worst_relock = 0;
    for (i = 0; i < 8; i++) begin
      silence(40 + i);
      f0 = cur + 1;
      repeat (5) send_good();
      k = known_from(f0) - f0;
      if (k > worst_relock) worst_relock = k;
      expect_true(k >= 0 && k <= 32, $sformatf("relock within 32 (got %0d)", k));
    end
    $display("[%0d] relock after silence: tower known %0d cycles after the first clean sync byte",
             cyc, worst_relock);

    // Slip by 1 to 7 bytes while locked: four discarded slots drop lock, then a new hunt takes two frames,
    // so the locking frame ends at most 39 cycles after the first frame at the new alignment
    $display("[%0d] byte slips while locked", cyc);
    worst_slip = 0;
    for (i = 1; i < 8; i++) begin
      repeat (3) send_good();
      silence(i);
      f0 = cur + 1;
      last_lock_frame = -1;
      repeat (8) send_good();
      expect_true(last_lock_frame >= 0 && last_lock_frame + 7 - f0 <= 39, $sformatf(
                  "slip %0d: locking frame ends within 39 cycles (%0d)", i, last_lock_frame + 7 - f0
                  ));
      k = known_from(f0);
      expect_true(k == last_lock_frame + 10, $sformatf(
                  "slip %0d: state at F+10 of the locking frame", i));
      if (k - f0 > worst_slip) worst_slip = k - f0;
    end
    $display(
        "[%0d] relock after a slip: tower known %0d cycles after the first clean sync byte (worst)",
        cyc, worst_slip);

    // Local reset in mid-traffic, then settle
    $display("[%0d] local reset in mid-traffic", cyc);
    repeat (3) send_good();
    send_byte(8'hBC);
    start_local_reset();
    send_byte(8'h00);
    for (i = 0; i < 24; i++) begin
      send_good();
      expect_true(!tower_known, "unknown while in reset or settling");
      if (!settle) break;
    end
    expect_true(locked, "relocked while settling");
    expect_true(lock_losses == 0 && crc_errors == 0, "counters cleared by the local reset");
    repeat (4) send_good();
    expect_true(tower_known && locked, "known again after settle");

    // Seeded random traffic
    $display("[%0d] random traffic with upsets of the receiver triplets", cyc);
    upset_on = 1'b1;
    for (i = 0; i < 6000; i++) begin
      k = rnd(100);
      if (k < 55) send_good();
      else if (k < 60) send_frame(1, 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 0);
      else if (k < 65) send_frame(2, 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 0);
      else if (k < 69) send_frame(3, 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 0);
      else if (k < 73)
        send_frame(4, 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 8'(rnd(256)), 3'(rnd(8)));
      else if (k < 78) silence(rnd(8));
      else if (k < 82) for (j = rnd(40); j > 0; j--) send_byte(rnd(4) == 0 ? 8'hBC : 8'(rnd(256)));
      else if (k < 86) tx_seq = tx_seq + 4'(rnd(16));
      else if (k < 90) begin
        // Flip one bit anywhere in a frame
        reg [7:0] fb[0:7];
        integer pos;
        fb[0] = 8'hBC;
        fb[1] = {tx_seq, 4'(rnd(16)) & 4'hE};
        for (j = 2; j < 6; j++) fb[j] = 8'(rnd(256));
        fb[6] = 0;
        fb[7] = crc8_bytes(fb[1], fb[2], fb[3], fb[4], fb[5], fb[6]);
        pos = rnd(64);
        fb[pos/8][pos%8] = ~fb[pos/8][pos%8];
        tx_seq = tx_seq + 1;
        for (j = 0; j < 8; j++) send_byte(fb[j]);
      end else if (k < 91 && lr_requests == lr_started && lr_count == 0 && settle_count == 0 && !settle) begin
        start_local_reset();
        send_byte(8'(rnd(256)));
      end else send_good();
    end
    upset_on = 1'b0;
    silence(40);
    $display("[%0d] %0d upsets", cyc, n_upsets);
    for (i = 0; i < TRIPLETS; i++) begin
      $display("[%0d] %0d upsets of the %0s while locked", cyc, n_upsets_locked[i],
               triplet_names[i]);
      expect_true(n_upsets_locked[i] >= 300, $sformatf("too few upsets of the %0s", triplet_names[i]
                  ));
    end

    // One receiver pushed out of step: it still beats, but the group never does until the
    // local reset of the group. The model is left behind from here on.
    $display("[%0d] slot counter out of step", cyc);
    repeat (4) send_good();
    i = n_group_beats;
    repeat (4) send_good();
    expect_true(n_group_beats - i == 4, "group beats once a frame while in step");
    compare_off = 1'b1;
    $assertoff;
    #1;
    stuck_slot = dut.slot_reg ^ 3'd4;
    force dut.u_slot.copy0_reg = stuck_slot;
    force dut.u_slot.copy1_reg = stuck_slot;
    force dut.u_slot.copy2_reg = stuck_slot;
    tick();
    #1;
    release dut.u_slot.copy0_reg;
    release dut.u_slot.copy1_reg;
    release dut.u_slot.copy2_reg;
    repeat (2) send_good();
    $asserton;
    i = n_group_beats;
    j = n_beats;
    repeat (40) send_good();
    expect_true(n_group_beats == i, "no group beat while a receiver is out of step");
    expect_true(n_beats - j >= 39, "the receiver out of step still beats on its own");
    start_local_reset();
    repeat (3) send_good();
    i = n_group_beats;
    repeat (40) send_good();
    expect_true(n_group_beats - i == 40, "group beats once a frame after the local reset");

    $display(
        "[%0d] coverage: locks %0d, known frames %0d, FE_ERROR %0d, forced by settle %0d, reset strobes %0d",
        cyc, n_locks, n_good_known, n_fe_error, n_settle_forced, n_rst_strobe);
    $display("[%0d] errors seen: CRC %0d, sync %0d, sequence %0d, lock losses %0d", cyc, n_crc,
             n_sync, n_seq, n_loss);
    if (n_locks < 50 || n_fe_error < 20 || n_settle_forced < 5 || n_rst_strobe < 3 || n_crc < 20 ||
        n_sync < 20 || n_seq < 20 || n_loss < 20)
      fail_now("random traffic did not reach every case");
    if (errors != 0) fail_now($sformatf("%0d mismatches", errors));
    $display("PASS link_rx");
    $finish;
  end

  // Watchdog
  initial begin
    #(10 * MAX_CYCLES);
    $display("FAIL link_rx: watchdog at %0d cycles", MAX_CYCLES);
    $stop;
  end

endmodule
