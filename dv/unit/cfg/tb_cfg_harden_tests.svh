// Refused commit timing

// Per-cycle record of the port and status signals, indexed like the monitor's cycle
bit rec_on = 0;
bit rec_pready[longint];
bit rec_busy[longint];
bit rec_inhibit[longint];
bit rec_flush[longint];
bit rec_apply[longint];
bit rec_refused[longint];

always @(posedge clk) begin
  if (rec_on) begin
    rec_pready[cycle] = pready;
    rec_busy[cycle] = dut.commit_busy;
    rec_inhibit[cycle] = commit_inhibit;
    rec_flush[cycle] = flush;
    rec_apply[cycle] = mask_apply;
    rec_refused[cycle] = dut.refused;
  end
end

function automatic longint next_set(ref bit record[longint], input longint from);
  for (longint c = from; record.exists(c); c++) if (record[c]) return c;
  return -1;
endfunction

// Check one recorded signal over a range of cycles
task automatic expect_range(string what, ref bit record[longint], input longint first,
                            input longint last, input bit value);
  for (longint c = first; c <= last; c++) begin
    if (!record.exists(c)) begin
      fail($sformatf("%s: cycle %0d not recorded", what, c));
      return;
    end
    if (record[c] != value) begin
      fail($sformatf("%s is %0d in cycle %0d, expected %0d from %0d to %0d", what, record[c], c,
                     value, first, last));
      return;
    end
  end
endtask

// A refused commit, then at once a held shadow write, a shadow read and a second
// commit, first alone and then with a mask request joined
task automatic test_refuse_timing();
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  for (int joined = 0; joined < 2; joined++) begin
    longint start, p1, p2, p3, p4, r1, s1, r2, s2, i1, d1, f1, i2, d2, f2, busy_end;
    $display("[%0d] refused commit, %s", cycle, joined ? "mask request joined" : "alone");
    wr(`TK_REG_LATENCY, 32'd95);
    wait_commit_idle();
    rec_pready.delete();
    rec_busy.delete();
    rec_inhibit.delete();
    rec_flush.delete();
    rec_apply.delete();
    rec_refused.delete();
    @(posedge clk);
    #1;
    start   = cycle;
    rec_on  = 1;
    pulse_mask_at_access = joined;
    wr(`TK_REG_CTRL, 32'h1);
    pulse_mask_at_access = 0;
    wr(`TK_REG_LATENCY, 32'd100 + joined);
    rd_check(`TK_REG_LATENCY, 32'd100 + joined);
    wr(`TK_REG_CTRL, 32'h1);
    wait_commit_idle();
    repeat (4) @(posedge clk);
    #1;
    rec_on = 0;

    // Completions of the four accesses
    p1 = next_set(rec_pready, start);
    p2 = next_set(rec_pready, p1 + 1);
    p3 = next_set(rec_pready, p2 + 1);
    p4 = next_set(rec_pready, p3 + 1);
    r1 = p1 - 1;
    s1 = r1 + 1;
    r2 = p4 - 1;
    $display("[%0d] commit at %0d, held write done %0d, read done %0d, second commit at %0d",
             cycle, r1, p2, p3, r2);

    // The hold ends with s + 454, so the held write goes on in s + 455
    if (p2 != s1 + 456)
      fail($sformatf("held shadow write PREADY at s + %0d, expected s + 456", p2 - s1));
    expect_range("PREADY during the held write", rec_pready, p1 + 1, s1 + 455, 0);
    if (p3 != p2 + 6) fail($sformatf("shadow read PREADY %0d cycles after the write", p3 - p2));
    if (p4 != p3 + 3) fail($sformatf("commit write PREADY %0d cycles after the read", p4 - p3));

    // Refusal flag from s + 454
    expect_range("COMMIT_REFUSED", rec_refused, start, s1 + 453, 0);
    if (!rec_refused[s1+454]) fail("COMMIT_REFUSED not set at s + 454");

    if (!joined) begin
      // Nothing inhibited, busy to s + 454, the second commit taken at once
      expect_range("inhibit of the refused commit", rec_inhibit, start, r2 + 1, 0);
      expect_range("COMMIT_BUSY before the write", rec_busy, start, r1, 0);
      expect_range("COMMIT_BUSY of the refused commit", rec_busy, r1 + 1, s1 + 454, 1);
      expect_range("COMMIT_BUSY after the refused commit", rec_busy, s1 + 455, r2, 0);
      s2 = r2 + 1;
    end else begin
      // Mask-only sequence from i = s + 454, the second commit waits for its end
      i1 = s1 + 454;
      d1 = i1 + 2;
      f1 = d1 + 2;
      expect_range("inhibit before the mask sequence", rec_inhibit, start, i1 - 1, 0);
      expect_range("inhibit of the mask sequence", rec_inhibit, i1, f1 + 128, 1);
      if (!rec_apply[d1+1] || next_set(rec_apply, start) != d1 + 1)
        fail("mask not applied at d + 1 of the joined sequence");
      if (!rec_flush[f1] || next_set(rec_flush, start) != f1)
        fail("mask-only flush not at d + 2");
      expect_range("COMMIT_BUSY before the write", rec_busy, start, r1, 0);
      expect_range("COMMIT_BUSY of the joined sequence", rec_busy, r1 + 1, f1 + 128, 1);
      if (r2 > f1 + 128) fail("second commit written after the mask sequence ended");
      s2 = f1 + 129;
      expect_range("inhibit between the sequences", rec_inhibit, f1 + 129, s2 + 453, 0);
    end

    // The second commit passes
    i2 = s2 + 454;
    d2 = i2 + 2;
    f2 = d2 + 455;
    busy_end = f2 + 128;
    expect_range("inhibit before the second commit", rec_inhibit, s2, i2 - 1, 0);
    expect_range("inhibit of the second commit", rec_inhibit, i2, f2 + 128, 1);
    if (next_set(rec_flush, i2) != f2) fail("second commit flush not at d + 455");
    expect_range("COMMIT_BUSY of the second commit", rec_busy, r2 + 1, busy_end, 1);
    if (rec_busy[busy_end+1]) fail("COMMIT_BUSY after f + 128 of the second commit");
    active_img = shadow_img;
    check_outputs("after the second commit");
    check_crc("after the second commit");
  end
endtask
