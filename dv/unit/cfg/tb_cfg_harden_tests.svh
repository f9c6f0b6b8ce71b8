// Refused commit timing, APB slave upsets and copy pipeline upsets

// Cycles with an upset, and cycles in which tmr_mismatch_o reported one
int upset_cycles = 0;
int mismatch_cycles = 0;

always @(posedge clk) if (rst_n && tmr_mismatch) mismatch_cycles++;

// First cycle out of the global reset, the sweep's n0
longint reset_release = -1;
bit reset_seen_high = 0;

always @(posedge clk) begin
  if (!rst_n) reset_seen_high = 0;
  else if (!reset_seen_high) begin
    reset_seen_high = 1;
    reset_release   = cycle;
  end
end

// Cycles of CFG_CRC and STATUS.SAFE_MODE, kept for the timing checks
longint crc_fault_cycle = -1;
longint safe_rise_cycle = -1;
bit safe_prev = 0;

always @(posedge clk) begin
  if (crc_fault && crc_fault_cycle < 0) crc_fault_cycle = cycle;
  if (rst_n && safe_mode && !safe_prev && safe_rise_cycle < 0) safe_rise_cycle = cycle;
  safe_prev <= safe_mode;
end

// Cycle of CFG_CRC after active word k changes in cycle c, by the sweep's rule
function automatic longint predict_crc_fault(int k, longint c);
  longint p = reset_release + ((c - k - reset_release + WORDS - 1) / WORDS) * WORDS;
  return p + 2 * WORDS + 1;
endfunction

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
  if (mismatch_cycles != 0) fail("tmr_mismatch_o raised with no upset");
endtask

// Keep written weight rows, and catch requests outside their access
int spurious_requests = 0;
bit rate_req_prev = 0, wt_req_prev2 = 0;

// Follow a transfer that the master dropped before its end, which the unit
// may still carry on with until its answer or the unit's reset
bit bus_open = 0, bus_cut_held = 0;
bit [15:0] bus_addr = 0;
wire bus_cut = bus_cut_held || (bus_open && !psel);

always @(posedge clk) begin
  if (!rst_n || local_rst) begin
    bus_open <= 0;
    bus_cut_held <= 0;
  end else begin
    bus_open <= psel && !(penable && pready);
    bus_cut_held <= bus_cut && !pready;
  end
  if (psel) bus_addr <= paddr;
end

function automatic bit rate_addr_ok(bit [15:0] a);
  return a >= 16'h0800 && a < 16'h0B00;
endfunction

always @(posedge clk) begin
  if (wt_store && wt_req && wt_write && (l1_ack || l2_ack) && !l1_err && !l2_err)
    wt_rows[wt_addr] = wt_wdata;

  // A request starts only in the access phase of its own register, or for a cut one
  if (rst_n && !local_rst) begin
    if (rate_req && !rate_req_prev && !(psel && penable && rate_addr_ok(paddr)) &&
        !(bus_cut && rate_addr_ok(bus_addr))) begin
      spurious_requests++;
      fail("health request without a health status access");
    end
    if (wt_req && !wt_req_prev2 && !(psel && penable && paddr == `TK_REG_NN_WCMD) &&
        !(bus_cut && bus_addr == `TK_REG_NN_WCMD)) begin
      spurious_requests++;
      fail("weight request without a weight command");
    end
  end
  rate_req_prev <= rate_req;
  wt_req_prev2  <= wt_req;
end

// Copies hit by one upset. More than one is a double upset, which the tests
// must catch as a failure, so +upset_copies=2 shows that they can fail.
int upset_copies = 1;

// Expect one reported cycle per upset cycle, one cycle later
task automatic check_mismatch_count(string where);
  repeat (2) @(posedge clk);
  #1;
  if (mismatch_cycles != upset_cycles)
    fail($sformatf("%s: tmr_mismatch_o high in %0d cycles after %0d upset cycles", where,
                   mismatch_cycles, upset_cycles));
endtask

`define TB_FLIP(path, b, c) \
  case (c) \
    0: path.copy0_reg[b] ^= 1'b1; \
    1: path.copy1_reg[b] ^= 1'b1; \
    default: path.copy2_reg[b] ^= 1'b1; \
  endcase

// Flip one bit of an APB slave triplet or of the shadow read flags and data
task automatic upset_apb(int which);
  int first = below(3);
  int b;
  upset_cycles++;
  case (which)
    0: b = below(6);
    1: b = below(53);
    2: b = below(3);
    3: b = below(32);
    default: b = (first == 0) ? below(11) : (first == 1) ? below(32) : below(24);
  endcase
  for (int n = 0; n < upset_copies; n++) begin
    int copy = (first + n) % 3;
    case (which)
      0: `TB_FLIP(dut.u_apb.u_control, b, copy)
      1: `TB_FLIP(dut.u_apb.u_request, b, copy)
      2: `TB_FLIP(dut.u_shadow.u_read_valid, b, copy)
      3: `TB_FLIP(dut.u_shadow.u_read_data, b, copy)
      default: begin
        case (first)
          0: `TB_FLIP(dut.u_apb.u_waddr, b, copy)
          1: `TB_FLIP(dut.u_apb.u_wdata_lo, b, copy)
          default: `TB_FLIP(dut.u_apb.u_wdata_hi, b, copy)
        endcase
      end
    endcase
  end
endtask

// Bound on the wait states of an access that no commit holds
function automatic int wait_bound(bit [15:0] a);
  if (a >= 16'h1000 && a < 16'h1700) return 4;
  if (a >= 16'h0800 && a < 16'h0B00) return 8;
  if (a == `TK_REG_NN_WCMD) return 16;
  return 1;
endfunction

// One access with upsets in its own cycles, checked against its bound
task automatic access_with_upsets(input bit write, input [15:0] a, input [31:0] d);
  bit done = 0;
  fork
    begin
      if (write) wr(a, d);
      else if (a >= 16'h1000) rd_check(a, shadow_img[(a-16'h1000)/4]);
      else begin
        bit [31:0] v;
        rd_value(a, v);
      end
      done = 1;
    end
    begin
      repeat (below(6)) begin
        @(negedge clk);
        if (!done) upset_apb(below(5));
      end
    end
  join
  if (last_waits > wait_bound(a))
    fail($sformatf("access to %h waited %0d cycles, bound %0d", a, last_waits, wait_bound(a)));
endtask

// Upsets in the slave's transfer state, request capture, weight registers and
// the shadow read flags, while idle and in mid-access
task automatic test_apb_upset();
  int upsets = 0;
  bit [55:0] row;
  bit [10:0] rows[$];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  wt_store = 1;
  wr(`TK_REG_CTRL, 32'h2);
  nn_hold_written = 1;
  write_random_config(60);

  $display("[%0d] weight rows written with upsets in mid-access", cycle);
  for (int k = 0; k < 24; k++) begin
    bit [10:0] a = (k % 2) ? {1'b1, 4'(below(16)), 6'(below(16))} : {1'b0, 4'(below(16)), 6'(below(64))};
    row = {rand32(), rand32()};
    access_with_upsets(1, `TK_REG_NN_WADDR, {21'd0, a});
    access_with_upsets(1, `TK_REG_NN_WDATA_LO, row[31:0]);
    access_with_upsets(1, `TK_REG_NN_WDATA_HI, {8'd0, row[55:32]});
    access_with_upsets(1, `TK_REG_NN_WCMD, 32'h1);
    if (!wt_rows.exists(a) || wt_rows[a] != row) fail($sformatf("weight row %h not written", a));
    rows.push_back(a);
  end

  $display("[%0d] idle upsets and mixed accesses", cycle);
  for (int k = 0; k < 400; k++) begin
    int op = below(6);
    int i;
    do i = below(WORDS); while (model_mask(i) == 0);
    repeat (below(8)) @(posedge clk);
    @(negedge clk);
    upset_apb(below(5));
    upsets++;
    case (op)
      0: access_with_upsets(1, 16'(word_addr(i)), legalize(i, rand32()));
      1, 2: access_with_upsets(0, 16'(word_addr(i)), 0);
      3: access_with_upsets(0, 16'(`TK_REG_HM_STATUS_BASE + 4 * below(N_RO)), 0);
      4: access_with_upsets(0, `TK_REG_STATUS, 0);
      default: begin
        repeat (20) begin
          @(negedge clk);
          upset_apb(below(5));
          upsets++;
        end
      end
    endcase
    if (k % 100 == 0) $display("[%0d] upset step %0d", cycle, k);
  end

  $display("[%0d] commit with upsets, then every shadow word and weight row read back", cycle);
  fork
    host_commit(0);
    begin
      wait (commit_inhibit);
      repeat (200) begin
        @(negedge clk);
        upset_apb(below(5));
        upsets++;
      end
    end
  join
  for (int k = 0; k < WORDS; k++)
    rd_check(16'(word_addr(k)), shadow_img[k], model_mask(k) == 0);
  foreach (rows[k]) begin
    wr(`TK_REG_NN_WADDR, {21'd0, rows[k]});
    wr(`TK_REG_NN_WCMD, 32'h2);
    rd_check(`TK_REG_NN_RDATA_LO, wt_rows[rows[k]][31:0]);
    rd_check(`TK_REG_NN_RDATA_HI, {8'd0, wt_rows[rows[k]][55:32]});
  end
  check_outputs("after APB upsets");
  check_crc("after APB upsets");
  wr(`TK_REG_CTRL, 32'h0);
  nn_hold_written = 0;
  wt_store = 0;
  check_mismatch_count("APB upsets");
  if (spurious_requests != 0) fail("upsets started health or weight requests");
  if (crc_faults != 0 || ecc_faults != 0) fail("APB upsets raised a fault");
  $display("[%0d] %0d upsets in the APB slave and shadow read flags", cycle, upsets);
endtask

// Flip one bit of a copy pipeline triplet
task automatic upset_copy(int which);
  int first = below(3);
  int b = (which == 0) ? below(9) : below(43);
  if (which > 1) begin
    upset_apb(2 + below(2));
    return;
  end
  upset_cycles++;
  for (int n = 0; n < upset_copies; n++) begin
    int copy = (first + n) % 3;
    if (which == 0) `TB_FLIP(dut.u_commit.u_decode_index, b, copy)
    else `TB_FLIP(dut.u_commit.u_load, b, copy)
  end
endtask

// One upset in every copy step of host and safe commits: the active set stays exact
task automatic test_copy_upset();
  int upsets = 0;
  bit [31:0] safe_img[WORDS];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  for (int n = 0; n < 4; n++) begin
    int steps = 0;
    $display("[%0d] host commit %0d with an upset in every copy step", cycle, n);
    write_random_config(120);
    fork
      host_commit(0);
      begin
        wait (dut.u_commit.state_q == 3'd5);
        while (dut.u_commit.state_q == 3'd5 || dut.load) begin
          @(negedge clk);
          upset_copy(steps % 3);
          steps++;
        end
      end
    join
    upsets += steps;
    if (steps < WORDS) fail($sformatf("only %0d copy steps upset", steps));
  end

  $display("[%0d] safe load with an upset in every copy step", cycle);
  fork
    begin
      @(posedge clk);
      #1;
      safe_request = 1;
      @(posedge clk);
      #1;
      safe_request = 0;
    end
    begin
      wait (dut.u_commit.state_q == 3'd5);
      while (dut.u_commit.state_q == 3'd5 || dut.load) begin
        @(negedge clk);
        upset_copy(upsets % 3);
        upsets++;
      end
    end
  join
  wait_commit_idle();
  for (int i = 0; i < WORDS; i++) begin
    safe_img[i] = default_img[i];
    if (i >= 'h100 && i < 'h1C0 && i % 2 == 0)
      safe_img[i] = (default_img[i] & ~32'h3000_3000) | (active_img[i] & 32'h3000_3000);
  end
  active_img = safe_img;
  model_safe = 1;
  check_outputs("after the safe load");
  check_crc("after the safe load");
  host_commit(0);

  repeat (3 * WORDS) @(posedge clk);
  #1;
  check_outputs("after the upset commits");
  check_crc("after the upset commits");
  check_mismatch_count("copy upsets");
  if (crc_faults != 0 || ecc_faults != 0) fail("copy upsets raised a fault");
  $display("[%0d] %0d upsets in the copy pipeline, active set exact", cycle, upsets);
endtask
