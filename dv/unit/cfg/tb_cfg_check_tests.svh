// Check pipeline and read path upsets

// Flip one copy of one bit of a check pipeline triplet, copies and triplets in turn
task automatic upset_check(int step);
  int which = step % 5;
  int first = (step / 5) % 3;
  int b;
  upset_cycles++;
  case (which)
    0: b = below(27);
    1, 2: b = below(24);
    3: b = 0;
    default: b = below(22);
  endcase
  for (int n = 0; n < upset_copies; n++) begin
    int copy = (first + n) % 3;
    case (which)
      0: `TB_FLIP(dut.u_commit.u_check.u_nominal, b, copy)
      1: `TB_FLIP(dut.u_commit.u_check.u_hot_on, b, copy)
      2: `TB_FLIP(dut.u_commit.u_check.u_dead_on, b, copy)
      3: `TB_FLIP(dut.u_commit.u_check.u_valid, b, copy)
      default: `TB_FLIP(dut.u_commit.u_check.u_result, b, copy)
    endcase
  end
endtask

// Write words at the edge of their ranges, in range or one step out
task automatic write_edge_words(int kind, bit bad);
  bit [31:0] v;
  case (kind)
    0: wr(`TK_REG_LATENCY, bad ? 32'(below(96)) : 32'd96);
    1: begin
      v = 1024 + below(1000000);
      wr(`TK_REG_TIME_NOMINAL, v);
      wr(`TK_REG_TIME_TOLERANCE, bad ? (v >> 2) + 1 + 32'(below(64)) : (v - 1) >> 2);
    end
    2: begin
      v = 1 + below(100000);
      wr(`TK_REG_HM_HOT_ON, v);
      wr(`TK_REG_HM_HOT_OFF, bad ? v + 1 + 32'(below(64)) : v);
    end
    3: begin
      v = 64 + below(100000);
      wr(`TK_REG_HM_DEAD_ON, v);
      wr(`TK_REG_HM_DEAD_OFF, bad ? v - 1 - 32'(below(64)) : v);
    end
    4: wr(16'(word_addr('hD0 + below(N_TOWERS))), bad ? 32'(49 + below(15)) : 32'd48);
    default: wr(16'(word_addr('hE0 + below(`TK_N_UNITS))), bad ? 32'(below(64)) : 32'd64);
  endcase
endtask

// Host commits with good and out-of-range words and an upset in every check cycle
task automatic test_check_upset();
  int upsets = 0;
  int pair_ends[3] = '{8, 11, 13};
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  for (int n = 0; n < 24; n++) begin
    int kind = n % 6;
    bit bad = (n / 6) % 2;
    int refused;
    write_random_config(20);
    write_edge_words(kind, bad);
    refused = first_refused(shadow_img);
    if (bad != (refused >= 0)) fail($sformatf("edge word kind %0d not set up as intended", kind));
    $display("[%0d] commit %0d, edge kind %0d, %s, upsets in the check", cycle, n, kind,
             bad ? $sformatf("word %0h out of range", refused) : "all words in range");
    fork
      host_commit(bad, refused);
      begin
        wait (dut.u_commit.state_q == 3'd2);
        while (dut.u_commit.state_q == 3'd2) begin
          @(negedge clk);
          upset_check(upsets);
          upsets++;
        end
      end
    join

    // Put the refused word and the later words of the pairs back in range
    if (bad) wr(16'(word_addr(refused)), legalize(refused, rand32()));
    foreach (pair_ends[k]) wr(16'(word_addr(pair_ends[k])), legalize(pair_ends[k], rand32()));
  end
  check_outputs("after check upsets");
  check_crc("after check upsets");
  check_mismatch_count("check upsets");
  if (crc_faults != 0 || ecc_faults != 0) fail("check upsets raised a fault");
  $display("[%0d] %0d upsets in the check pipeline", cycle, upsets);
endtask

// Flip one copy of one bit of a read path triplet
task automatic upset_read(int which);
  int first = below(3);
  int b;
  upset_cycles++;
  case (which)
    0: b = below(32);
    1: b = below(58);
    2: b = below(47);
    default: b = 0;
  endcase
  for (int n = 0; n < upset_copies; n++) begin
    int copy = (first + n) % 3;
    case (which)
      0: `TB_FLIP(dut.u_apb.u_prdata, b, copy)
      1: `TB_FLIP(dut.u_apb.u_rdata, b, copy)
      2: `TB_FLIP(dut.u_regs.u_decode, b, copy)
      3: `TB_FLIP(dut.u_shadow.u_read_single, b, copy)
      default: `TB_FLIP(dut.u_mismatch, b, copy)
    endcase
  end
endtask

// One read with an upset in each of its cycles, checked against its expected value
task automatic read_with_upsets(input [15:0] a, input [31:0] expected);
  bit done = 0;
  fork
    begin
      rd_check(a, expected);
      done = 1;
    end
    begin
      while (!done) begin
        @(negedge clk);
        if (!done) upset_read(below(5));
      end
    end
  join
endtask

function automatic bit [31:0] health_word(int r);
  return {
    3'd0, ro_mask[r], hm_automask[r], hm_stuck[r], hm_dead[r], hm_hot[r], 8'hA5, 8'(r), ~8'(r)
  };
endfunction

// Upsets in the read data, the last weight read, the held decode, the corrected
// flag of the shadow and the mismatch flag, during reads of every kind
task automatic test_read_upset();
  int upsets;
  bit [31:0] status;
  bit [10:0] rows[$];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  wt_store = 1;
  wr(`TK_REG_CTRL, 32'h2);
  nn_hold_written = 1;
  write_random_config(60);
  host_commit(0);

  $display("[%0d] weight rows written and read back with upsets", cycle);
  for (int k = 0; k < 16; k++) begin
    bit [10:0] a = (k % 2) ? {1'b1, 4'(below(16)), 6'(below(16))} :
        {1'b0, 4'(below(16)), 6'(below(64))};
    bit [55:0] row = {rand32(), rand32()};
    wr(`TK_REG_NN_WADDR, {21'd0, a});
    wr(`TK_REG_NN_WDATA_LO, row[31:0]);
    wr(`TK_REG_NN_WDATA_HI, {8'd0, row[55:32]});
    wr(`TK_REG_NN_WCMD, 32'h1);
    rows.push_back(a);
  end

  $display("[%0d] mixed reads with upsets in every cycle", cycle);
  for (int k = 0; k < 600; k++) begin
    int i = random_mapped();
    int r = below(N_RO);
    case (below(6))
      0: read_with_upsets(16'(word_addr(i)), shadow_img[i]);
      1: read_with_upsets(16'(`TK_REG_HM_STATUS_BASE + 4 * r), health_word(r));
      2: begin
        bit [10:0] a = rows[below(rows.size())];
        wr(`TK_REG_NN_WADDR, {21'd0, a});
        wr(`TK_REG_NN_WCMD, 32'h2);
        repeat (below(40)) begin
          @(negedge clk);
          upset_read(below(5));
        end
        read_with_upsets(`TK_REG_NN_RDATA_LO, wt_rows[a][31:0]);
        read_with_upsets(`TK_REG_NN_RDATA_HI, {8'd0, wt_rows[a][55:32]});
        read_with_upsets(`TK_REG_NN_WSTATUS, a[10] ? 32'h1 : 32'h2);
      end
      3: read_with_upsets(`TK_REG_CFG_CRC, crc32_image(active_img));
      4: read_with_upsets(`TK_REG_ID, `TK_ID_VALUE);
      default: begin
        read_with_upsets(`TK_REG_CFG_ECC, 0);
        read_with_upsets(`TK_REG_SHADOW_SCRUB, 0);
      end
    endcase
    if (k % 100 == 0) $display("[%0d] read step %0d", cycle, k);
  end

  $display("[%0d] idle upsets through scrub sweeps", cycle);
  repeat (4000) begin
    @(negedge clk);
    upset_read(below(5));
  end
  upsets = upset_cycles;
  rd_check(`TK_REG_CFG_ECC, 0);
  rd_check(`TK_REG_SHADOW_SCRUB, 0);
  rd_value(`TK_REG_STATUS, status);
  if (status[8]) fail("STATUS[8] set with no shadow error");
  wr(`TK_REG_CTRL, 32'h0);
  nn_hold_written = 0;
  wt_store = 0;
  check_outputs("after read upsets");
  check_mismatch_count("read upsets");
  if (crc_faults != 0 || ecc_faults != 0) fail("read upsets raised a fault");
  $display("[%0d] %0d upsets in the read path", cycle, upsets);
endtask
