// Directed and random tests of the configuration unit

`define TB_RAM dut.u_shadow.u_ram.g_macro.g_slice[0].g_512.u_macro.mem

// One-cycle pulses and the cycles they were seen in
longint snap_cycle = -1, fault_pop_cycle = -1, mask_pop_cycle = -1;
int snap_pulses = 0, fault_pops = 0, mask_pops = 0;

always @(posedge clk) begin
  if (snapshot) begin
    snap_pulses++;
    snap_cycle = cycle;
  end
  if (fault_pop) begin
    fault_pops++;
    fault_pop_cycle = cycle;
  end
  if (masklog_pop) begin
    mask_pops++;
    mask_pop_cycle = cycle;
  end
end

// Weight request stays up with a stable address until its acknowledge
bit wt_req_prev = 0;
bit [10:0] wt_addr_prev;
always @(posedge clk) begin
  if (wt_req_prev && !wt_req && !(l1_ack || l2_ack) && !local_rst && unit_rst[6:5] == 0);
  if (wt_req_prev && wt_req && wt_addr != wt_addr_prev) fail("wt_addr_o changed under a request");
  wt_req_prev  <= wt_req && !(l1_ack || l2_ack);
  wt_addr_prev <= wt_addr;
end

// Wait until the scrubber has read word i, so it leaves the word alone for a sweep
task automatic wait_scrub_past(int i);
  do @(posedge clk); while (!(dut.scrub_sh_en && !dut.scrub_sh_we && dut.scrub_sh_index == 9'(i)));
  repeat (6) @(posedge clk);
  #1;
endtask

// Bring a field into its range
// The words of a cross-word rule (TIME_NOMINAL and TIME_TOLERANCE, HM_HOT_ON and HM_HOT_OFF,
// HM_DEAD_ON and HM_DEAD_OFF) are drawn against their partner in the shadow set, because the
// check refuses the later word of a pair that breaks its rule.
function automatic bit [31:0] legalize(int i, bit [31:0] v);
  longint low, high;
  longint nominal = longint'(shadow_img[7][26:0]);
  longint tolerance = longint'(shadow_img[8][23:0]);
  longint field_span = longint'(1) << 24;
  v &= model_mask(i);
  case (i)
    1: v[7:0] = 96 + v[7:0] % 160;
    2: for (int f = 0; f < 4; f++) v[8*f+:6] = 1 + v[8*f+:6] % 32;
    3: if (v[3:0] == 0) v[3:0] = 1;
    7: begin
      low  = (4 * tolerance + 1 > 1024) ? 4 * tolerance + 1 : 1024;
      high = (longint'(1) << 27) - 1 - tolerance;
      v[26:0] = 27'(low + longint'(v[26:0]) % (high - low + 1));
    end
    8: begin
      high = (nominal - 1) / 4;
      if ((longint'(1) << 27) - 1 - nominal < high) high = (longint'(1) << 27) - 1 - nominal;
      if (field_span - 1 < high) high = field_span - 1;
      if (high < 0) high = 0;
      v[23:0] = 24'(longint'(v[23:0]) % (high + 1));
    end
    9: if (v[15:0] < 16) v[15:0] = 16;
    10: begin
      low = longint'(shadow_img[11][23:0]);
      v[23:0] = 24'(low + longint'(v[23:0]) % (field_span - low));
    end
    11: v[23:0] = 24'(longint'(v[23:0]) % (longint'(shadow_img[10][23:0]) + 1));
    12: v[23:0] = 24'(longint'(v[23:0]) % (longint'(shadow_img[13][23:0]) + 1));
    13: begin
      low = longint'(shadow_img[12][23:0]);
      v[23:0] = 24'(low + longint'(v[23:0]) % (field_span - low));
    end
    default: ;
  endcase
  if (i >= 'hD0 && i < 'hE0) v[5:0] = v[5:0] % 49;
  if (i >= 'hE0 && i < 'hEB && v[15:0] < 64) v[15:0] = 64;
  if (i >= 'h100 && i < 'h1C0 && i % 2 == 0) begin
    if (v[3:0] == 0) v[3:0] = 1;
    if (v[19:16] == 0) v[19:16] = 2;
    if (v[13:12] == 3) v[13:12] = 2;
    if (v[29:28] == 3) v[29:28] = 1;
  end
  if (i >= 'h100 && i < 'h1C0 && i % 2 == 1) v[5:0] = v[5:0] % 49;
  return v;
endfunction

function automatic int first_refused(bit [31:0] img[WORDS]);
  for (int i = 0; i < WORDS; i++) if (model_mask(i) != 0 && !model_in_range(i, img)) return i;
  return -1;
endfunction

// Write a random legal configuration into the shadow set
task automatic write_random_config(int count);
  for (int k = 0; k < count; k++) begin
    int i;
    do i = below(WORDS); while (model_mask(i) == 0);
    wr(16'(word_addr(i)), legalize(i, rand32()));
  end
endtask

// First access, reset state and every register read back
task automatic test_regs();
  bit [31:0] v, ev;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  $display("[%0d] first access after reset waited %0d cycles", cycle, last_waits);
  if (last_waits < 440) fail("first access was not held through the shadow init");
  rd_check(`TK_REG_VERSION, `TK_VERSION_VALUE);
  flywheel = 1;
  rd_check(`TK_REG_STATUS, 32'h0000_0040);
  flywheel = 0;
  check_outputs("after reset");
  check_crc("after reset");
  rd_check(`TK_REG_COMMIT_COUNT, 0);
  rd_check(`TK_REG_CFG_ECC, 0);
  rd_check(`TK_REG_SHADOW_SCRUB, 0);

  $display("[%0d] shadow set: reset values", cycle);
  for (int i = 0; i < WORDS; i++) rd_check(16'(word_addr(i)), default_img[i], model_mask(i) == 0);

  $display("[%0d] shadow set: write and read back every word", cycle);
  for (int i = 0; i < WORDS; i++) begin
    v = rand32();
    wr(16'(word_addr(i)), v, model_mask(i) == 0);
  end
  for (int i = 0; i < WORDS; i++) rd_check(16'(word_addr(i)), shadow_img[i], model_mask(i) == 0);
  check_outputs("after shadow writes");

  $display("[%0d] control and neural registers", cycle);
  wr(`TK_REG_CTRL, 32'hFFFF_FFFE);
  nn_hold_written = 1;
  rd_check(`TK_REG_CTRL, 32'h0000_0102);
  if (!nn_hold || !irq_enable) fail("CTRL bits do not reach nn_hold_o and irq_enable_o");
  rd_check(`TK_REG_STATUS, 32'h0000_0080);
  wr(`TK_REG_CTRL, 32'h0);
  nn_hold_written = 0;
  rd_check(`TK_REG_CTRL, 32'h0);
  if (nn_hold || irq_enable) fail("CTRL bits did not clear");
  wr(`TK_REG_NN_WADDR, 32'hFFFF_F7C5);
  rd_check(`TK_REG_NN_WADDR, 32'h0000_07C5);
  wr(`TK_REG_NN_WDATA_LO, 32'hDEAD_BEEF);
  rd_check(`TK_REG_NN_WDATA_LO, 32'hDEAD_BEEF);
  wr(`TK_REG_NN_WDATA_HI, 32'hFFAB_CDEF);
  rd_check(`TK_REG_NN_WDATA_HI, 32'h00AB_CDEF);
  rd_check(`TK_REG_CNT_SNAP, 0);
  rd_check(`TK_REG_FAULT_POP, 0);
  rd_check(`TK_REG_MASKLOG_POP, 0);
  rd_check(`TK_REG_NN_WCMD, 0);

  $display("[%0d] status inputs", cycle);
  rd_value(`TK_REG_EVENT_NUMBER, v);
  ev = event_number;
  if (v != ev - 32'(cycle - last_done) - 1)
    fail($sformatf(
         "EVENT_NUMBER %0d is not the value of the access cycle (%0d)",
         v,
         ev - 32'(cycle - last_done) - 1
         ));
  rd_check(`TK_REG_ELAPSED_LO, snap_elapsed[31:0]);
  rd_check(`TK_REG_ELAPSED_HI, {16'd0, snap_elapsed[47:32]});
  rd_check(`TK_REG_LIVE_LO, snap_live[31:0]);
  rd_check(`TK_REG_LIVE_HI, {16'd0, snap_live[47:32]});
  rd_check(`TK_REG_DEAD_LO, snap_dead[31:0]);
  rd_check(`TK_REG_DEAD_HI, {16'd0, snap_dead[47:32]});
  rd_check(`TK_REG_TIME_LO, snap_time[31:0]);
  rd_check(`TK_REG_TIME_HI, {16'd0, snap_time[47:32]});
  for (int k = 0; k < 5; k++) rd_check(16'(`TK_REG_CLASS_BASE + 4 * k), class_counts[32*k+:32]);
  rd_check(`TK_REG_SPIKE_OVERFLOW, spike_overflow_count);
  rd_check(`TK_REG_PPS_STATUS, {pps_step_count, pps_early_count});
  rd_check(`TK_REG_TMR_MISMATCH, tmr_mismatch_count);
  for (int e = 0; e < N_ENG; e++) begin
    rd_check(16'(`TK_REG_ENG_FIRED_BASE + 4 * e), eng_fired_counts[32*e+:32]);
    rd_check(16'(`TK_REG_ENG_PASSED_BASE + 4 * e), eng_passed_counts[32*e+:32]);
    rd_check(16'(`TK_REG_PRESC_COUNT_BASE + 4 * e), {16'd0, presc_counts[16*e+:16]});
  end
  for (int t = 0; t < N_TOWERS; t++) begin
    bit [15:0] base = 16'(`TK_REG_LINK_BASE + 16 * t);
    rd_check(base, {24'd0, fe_flags[4*t+:4], 2'd0, tower_known[t], link_locked[t]});
    rd_check(base + 4, {link_sync[16*t+:16], link_crc[16*t+:16]});
    rd_check(base + 8, {16'd0, link_seq[16*t+:16]});
    rd_check(base + 12, {16'd0, link_loss[16*t+:16]});
  end
  rd_check(`TK_REG_FAULT_STATUS, {fault_overflow, 10'd0, fault_level});
  rd_check(`TK_REG_FAULT_HEAD, fault_valid ? {1'b1, 19'd0, fault_cause, 4'd0, fault_unit} : 32'd0);
  rd_check(`TK_REG_FAULT_TIME_LO, fault_valid ? fault_time[31:0] : 32'd0);
  rd_check(`TK_REG_FAULT_TIME_HI, fault_valid ? {16'd0, fault_time[47:32]} : 32'd0);
  rd_check(`TK_REG_WD_RESETS, {16'd0, wd_resets});
  rd_check(`TK_REG_QUEUE_ECC_COUNT, {16'd0, ecc_counts[0+:16]});
  rd_check(`TK_REG_RATE_ECC_COUNT, {16'd0, ecc_counts[16+:16]});
  rd_check(`TK_REG_FLIGHT_ECC_COUNT, {16'd0, ecc_counts[32+:16]});
  rd_check(`TK_REG_FAULT_ECC_COUNT, {16'd0, ecc_counts[48+:16]});
  rd_check(`TK_REG_MASKLOG_ECC_COUNT, {16'd0, ecc_counts[64+:16]});
  rd_check(`TK_REG_MASKLOG_STATUS, {masklog_overflow, 10'd0, masklog_level});
  rd_check(`TK_REG_MASKLOG_HEAD, masklog_valid ?
           {1'b1, 19'd0, masklog_cause, masklog_new, masklog_readout} : 32'd0);
  rd_check(`TK_REG_MASKLOG_TIME_LO, masklog_valid ? masklog_time[31:0] : 32'd0);
  rd_check(`TK_REG_MASKLOG_TIME_HI, masklog_valid ? {16'd0, masklog_time[47:32]} : 32'd0);
  rd_check(`TK_REG_NN_ECC_COUNT, {l1_unc + l2_unc, l1_corr + l2_corr});
  rd_check(`TK_REG_NN_INVALID, {l2_invalid, l1_invalid});
  for (int k = 0; k < 24; k++) begin
    int r = (k < 4) ? k * 63 : below(N_RO);
    rd_check(
        16'(`TK_REG_HM_STATUS_BASE + 4 * r), {
        3'd0, ro_mask[r], hm_automask[r], hm_stuck[r], hm_dead[r], hm_hot[r], 8'hA5, 8'(r), ~8'(r)
        });
  end

  $display("[%0d] pulses on the access cycle", cycle);
  wr(`TK_REG_CNT_SNAP, 0);
  if (snap_pulses != 1 || snap_cycle != last_done - 1)
    fail("snapshot_o not one pulse in the access cycle");
  wr(`TK_REG_FAULT_POP, 0);
  if (fault_pops != 1 || fault_pop_cycle != last_done - 1)
    fail("fault_pop_o not one pulse in the access cycle");
  wr(`TK_REG_MASKLOG_POP, 0);
  if (mask_pops != 1 || mask_pop_cycle != last_done - 1)
    fail("masklog_pop_o not one pulse in the access cycle");

  $display("[%0d] weight commands", cycle);
  wr(`TK_REG_CTRL, 32'h2);
  nn_hold_written = 1;
  wr(`TK_REG_NN_WADDR, 32'h0000_0147);
  wr(`TK_REG_NN_WDATA_LO, 32'h1111_2222);
  wr(`TK_REG_NN_WDATA_HI, 32'h0033_4444);
  fork
    begin
      wr(`TK_REG_NN_WCMD, 32'h1);
    end
    begin
      wait (wt_req);
      #1;
      if (!wt_write || wt_addr != 11'h147 || wt_wdata != 56'h33_4444_1111_2222)
        fail("weight write request carries the wrong row");
    end
  join
  wr(`TK_REG_NN_WADDR, 32'h0000_0400 | (3 << 6) | 5);
  wr(`TK_REG_NN_WCMD, 32'h2);
  rd_check(`TK_REG_NN_RDATA_LO, l2_rdata[31:0]);
  rd_check(`TK_REG_NN_RDATA_HI, {8'd0, l2_rdata[55:32]});
  if (l2_rdata[55:45] != 11'h4C5) fail("layer 2 saw the wrong row address");
  rd_check(`TK_REG_NN_WSTATUS, 32'h1);
  wr(`TK_REG_NN_WADDR, 32'h0000_0009);
  wr(`TK_REG_NN_WCMD, 32'h2);
  rd_check(`TK_REG_NN_RDATA_LO, l1_rdata[31:0]);
  if (l1_rdata[10:0] != 11'h009) fail("layer 1 saw the wrong row address");
  rd_check(`TK_REG_NN_WSTATUS, 32'h2);
  wr(`TK_REG_NN_WCMD, 32'h0);
  wr(`TK_REG_CTRL, 32'h0);
  nn_hold_written = 0;
  check_outputs("end");
endtask

// Every PSLVERR case
task automatic test_errors();
  bit [15:0] unmapped[] = '{
      16'h0028,
      16'h0002,
      16'h0101,
      16'h0144,
      16'h017C,
      16'h02C0,
      16'h0300,
      16'h03FC,
      16'h052C,
      16'h05FC,
      16'h0614,
      16'h0724,
      16'h07FC,
      16'h0B00,
      16'h0C00,
      16'h1044,
      16'h10FC,
      16'h1150,
      16'h130C,
      16'h1308,
      16'h13B0,
      16'h13AC,
      16'h1700,
      16'h2000,
      16'hFFFC
  };
  bit [15:0] read_only[] = '{
      `TK_REG_ID,
      `TK_REG_VERSION,
      `TK_REG_STATUS,
      `TK_REG_COMMIT_TIME,
      `TK_REG_CFG_CRC,
      `TK_REG_COMMIT_COUNT,
      `TK_REG_CFG_ECC,
      `TK_REG_SHADOW_SCRUB,
      `TK_REG_EVENT_NUMBER,
      `TK_REG_TMR_MISMATCH,
      16'h0284,
      16'h0404,
      16'h04FC,
      `TK_REG_FAULT_HEAD,
      `TK_REG_WD_RESETS,
      `TK_REG_QUEUE_ECC_COUNT,
      `TK_REG_MASKLOG_ECC_COUNT,
      `TK_REG_MASKLOG_HEAD,
      `TK_REG_NN_RDATA_LO,
      `TK_REG_NN_WSTATUS,
      `TK_REG_NN_INVALID,
      16'h0800,
      16'h0AFC
  };
  bit [31:0] rd;
  bit err;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);

  $display("[%0d] unmapped addresses", cycle);
  foreach (unmapped[k]) begin
    rd_check(unmapped[k], 0, 1);
    wr(unmapped[k], 32'hFFFF_FFFF, 1);
  end
  $display("[%0d] writes to read-only registers", cycle);
  foreach (read_only[k]) wr(read_only[k], 32'h5A5A_5A5A, 1);
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  rd_check(`TK_REG_STATUS, 0);

  $display("[%0d] partial strobes", cycle);
  for (int s = 0; s < 15; s++) begin
    apb(1, `TK_REG_CTRL, 32'h102, 4'(s), rd, err);
    if (!err) fail($sformatf("PSTRB %h accepted on CTRL", s));
    apb(1, `TK_REG_LATENCY, 32'd100, 4'(s), rd, err);
    if (!err) fail($sformatf("PSTRB %h accepted on the shadow set", s));
    apb(1, `TK_REG_FAULT_POP, 0, 4'(s), rd, err);
    if (!err) fail($sformatf("PSTRB %h accepted on FAULT_POP", s));
  end
  rd_check(`TK_REG_CTRL, 0);
  rd_check(`TK_REG_LATENCY, 192);
  if (fault_pops != 0) fail("refused write popped the fault log");

  $display("[%0d] units in local reset", cycle);
  unit_rst[`TK_UNIT_LINK] = 1;
  rd_check(16'h0400, 0, 1);
  rd_check(16'h04F8, 0, 1);
  rd_check(16'h04F0, 0, 1);
  rd_check(`TK_REG_FAULT_STATUS, {fault_overflow, 10'd0, fault_level});
  unit_rst = 0;
  rd_check(16'h0400, {24'd0, fe_flags[3:0], 2'd0, tower_known[0], link_locked[0]});
  unit_rst[`TK_UNIT_HEALTH] = 1;
  rd_check(`TK_REG_MASKLOG_HEAD, 0, 1);
  wr(`TK_REG_MASKLOG_POP, 0, 1);
  rd_check(16'h0800, 0, 1);
  rd_check(16'h0A00, 0, 1);
  rd_check(16'h06F0, 0, 1);
  if (mask_pops != 0) fail("mask log popped while the monitor was in reset");
  unit_rst = 0;
  for (int u = `TK_UNIT_L1; u <= `TK_UNIT_L2; u++) begin
    unit_rst[u] = 1;
    rd_check(`TK_REG_NN_WADDR, 0, 1);
    wr(`TK_REG_NN_WDATA_LO, 1, 1);
    rd_check(`TK_REG_NN_INVALID, 0, 1);
    unit_rst = 0;
  end
  rd_check(`TK_REG_NN_WDATA_LO, 0);
  for (int u = 0; u < 10; u++) begin
    if (u == `TK_UNIT_LINK || u == `TK_UNIT_HEALTH || u == `TK_UNIT_L1 || u == `TK_UNIT_L2)
      continue;
    unit_rst[u] = 1;
    rd_check(16'h0400, {24'd0, fe_flags[3:0], 2'd0, tower_known[0], link_locked[0]});
    rd_check(`TK_REG_NN_INVALID, {l2_invalid, l1_invalid});
    unit_rst = 0;
  end

  $display("[%0d] health read cut by a monitor reset", cycle);
  rate_delay = 200;
  fork
    rd_check(16'h0804, 0, 1);
    begin
      repeat (20) @(posedge clk);
      #1;
      if (!rate_req) fail("rate_rd_req_o not held while waiting");
      unit_rst[`TK_UNIT_HEALTH] = 1;
    end
  join
  unit_rst   = 0;
  rate_delay = 2;
  repeat (3) @(posedge clk);
  #1;
  if (rate_req) fail("rate_rd_req_o held after the abort");
  rd_check(16'h0808, {
           3'd0, ro_mask[2], hm_automask[2], hm_stuck[2], hm_dead[2], hm_hot[2], 8'hA5, 8'd2, ~8'd2
           });

  $display("[%0d] weight command errors", cycle);
  wr(`TK_REG_NN_WADDR, 32'h0000_0001);
  wt_requests = 0;
  wr(`TK_REG_NN_WCMD, 32'h3, 1);
  wr(`TK_REG_NN_WADDR, 32'h0000_0400 | (2 << 6) | 16);
  wr(`TK_REG_NN_WCMD, 32'h2, 1);
  wr(`TK_REG_NN_WCMD, 32'h1, 1);
  wr(`TK_REG_NN_WADDR, 32'h0000_0400 | (2 << 6) | 15);
  if (wt_requests != 0) fail("refused weight command reached a layer");
  wr(`TK_REG_NN_WCMD, 32'h1, 1);
  if (wt_requests != 1) fail("weight write did not reach the layer");
  wr(`TK_REG_NN_WADDR, 32'h0000_0005);
  wt_force_err = 1;
  wr(`TK_REG_NN_WCMD, 32'h2, 1);
  wt_force_err = 0;
  rd_check(`TK_REG_NN_WSTATUS, 0);
  fork
    wr(`TK_REG_NN_WCMD, 32'h2, 1);
    begin
      wait (wt_req);
      #1;
      unit_rst[`TK_UNIT_L2] = 1;
    end
  join
  unit_rst = 0;
  check_outputs("end");
endtask

// Sequence order, drain, held shadow access, modes and shared requests
task automatic test_commit();
  bit [31:0] v;
  longint held_done;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  write_random_config(200);
  host_commit(0);
  $display("[%0d] random configuration committed", cycle);

  $display("[%0d] drain waits on window_busy_i and events_in_flight_i", cycle);
  wr(`TK_REG_LATENCY, 32'd99);
  window_busy = 1;
  fork
    host_commit(0);
    begin
      wait (commit_inhibit);
      repeat (60) @(posedge clk);
      #1;
      if (seq_drained >= 0 || seq_flush >= 0) fail("copy ran while a window was open");
      window_busy = 0;
      in_flight   = 1;
      repeat (40) @(posedge clk);
      #1;
      if (seq_flush >= 0) fail("copy ran while events were in flight");
      in_flight = 0;
    end
  join
  if (seq_drained - seq_rise < 100) fail("drain ended before the inputs fell");
  if (seq_flush - seq_drained < 448) fail("copy shorter than the shadow set");
  $display("[%0d] inhibit %0d, drained %0d, flush %0d, release %0d", cycle, seq_rise, seq_drained,
           seq_flush, seq_fall);

  $display("[%0d] shadow write held during a commit", cycle);
  wr(`TK_REG_CTRL, 32'h1);
  wr(`TK_REG_LATENCY, 32'd150);
  held_done = last_done;
  if (seq_flush < 0 || held_done <= seq_flush - 1 || seq_flush < seq_rise)
    fail("shadow write completed before the copy ended");
  if (last_waits < 400) fail($sformatf("shadow write waited only %0d cycles", last_waits));
  $display("[%0d] shadow write waited %0d cycles, completed at %0d, flush at %0d", cycle,
           last_waits, held_done, seq_flush);
  wait_commit_idle();
  if (cfg_latency != active_img[1][7:0] || cfg_latency == 150)
    fail("commit took a shadow write made after its request");
  rd_check(`TK_REG_LATENCY, 150);
  rd_check(16'(`TK_REG_TILE_BASE + 8), shadow_img['h102]);
  host_commit(0);

  $display("[%0d] shadow write held while the commit drains", cycle);
  begin
    bit flushed = 0;
    window_busy = 1;
    wr(`TK_REG_CTRL, 32'h1);
    active_img = shadow_img;
    fork
      begin
        wait (commit_inhibit);
        repeat (8) @(posedge clk);
        #1;
        wr(`TK_REG_LATENCY, 32'd151);
        if (!flushed) fail("shadow write completed while the commit was draining");
      end
      begin
        wait (commit_inhibit);
        repeat (40) @(posedge clk);
        #1;
        window_busy = 0;
      end
      begin
        wait (commit_inhibit);
        @(posedge flush);
        flushed = 1;
      end
    join
    wait_commit_idle();
    if (cfg_latency == 151) fail("commit took a shadow write made while it drained");
    rd_check(`TK_REG_LATENCY, 151);
    host_commit(0);
  end

  $display("[%0d] the four modes", cycle);
  for (int m = 0; m < 4; m++) begin
    wr(`TK_REG_MODE, m);
    wr(16'(`TK_REG_MODE_CFG_BASE + 8 * m), rand32());
    wr(16'(`TK_REG_MODE_CFG_BASE + 8 * m + 4), rand32());
    wr(16'(`TK_REG_PRESCALE_BASE + 32 * m + 4 * below(8)), rand32());
    host_commit(0);
    rd_value(`TK_REG_STATUS, v);
    if (v[5:4] != m || v[7] != nn_hold) fail("STATUS mode or neural hold");
  end

  $display("[%0d] host commit and mask update in one cycle", cycle);
  wr(`TK_REG_HM_HOT_ON, 32'd2000);
  wr(`TK_REG_HM_HOT_OFF, 32'd1500);
  host_commit(0, 0, 1);

  $display("[%0d] mask update alone", cycle);
  begin
    int seq_before = seq_count, apply_before = apply_count;
    @(posedge clk);
    #1;
    mask_request = 1;
    @(posedge clk);
    #1;
    mask_request = 0;
    wait_commit_idle();
    if (seq_count != seq_before + 1 || apply_count != apply_before + 1)
      fail("mask update sequence");
    check_outputs("after mask update");
  end

  $display("[%0d] requests after the copy step wait for the next sequence", cycle);
  begin
    int seq_before = seq_count, apply_before = apply_count;
    bit [31:0] count_before, count_after;
    rd_value(`TK_REG_COMMIT_COUNT, count_before);
    @(posedge clk);
    #1;
    mask_request = 1;
    @(posedge clk);
    #1;
    mask_request = 0;
    wait (mask_apply);
    repeat (5) @(posedge clk);
    #1;
    mask_request = 1;
    @(posedge clk);
    #1;
    mask_request = 0;
    wr(`TK_REG_WINDOWS, 32'h0101_0101);
    wr(`TK_REG_CTRL, 32'h1);
    wr(`TK_REG_CTRL, 32'h1);
    wait_commit_idle();
    active_img = shadow_img;
    rd_value(`TK_REG_COMMIT_COUNT, count_after);
    if (seq_count != seq_before + 2)
      fail($sformatf("%0d sequences, expected 2", seq_count - seq_before));
    if (count_after != count_before + 32'h0002_0001)
      fail("two commit writes did not make one commit");
    if (apply_count != apply_before + 2) fail("waiting mask update not applied");
    check_outputs("after waiting requests");
    check_crc("after waiting requests");
  end
endtask

// Refusal of every checked field
task automatic test_refuse();
  bit [31:0] v;
  int case_index[$];
  bit [31:0] case_value[$];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  begin
    case_index.push_back(1);
    case_value.push_back(95);
  end
  begin
    case_index.push_back(1);
    case_value.push_back(0);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0808_0400);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0808_0421);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0808_0008);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0808_2108);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0800_0408);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h2108_0408);
  end
  begin
    case_index.push_back(2);
    case_value.push_back(32'h0008_0408);
  end
  begin
    case_index.push_back(3);
    case_value.push_back(32'h0000_0100);
  end
  begin
    case_index.push_back(7);
    case_value.push_back(1023);
  end
  begin
    case_index.push_back(9);
    case_value.push_back(15);
  end
  begin
    case_index.push_back(11);
    case_value.push_back(1001);
  end
  begin
    case_index.push_back('hD0 + 3);
    case_value.push_back(49);
  end
  begin
    case_index.push_back('hD0 + 15);
    case_value.push_back(63);
  end
  begin
    case_index.push_back('hE0 + 9);
    case_value.push_back(63);
  end
  begin
    case_index.push_back('hE0);
    case_value.push_back(0);
  end
  begin
    case_index.push_back('h100 + 2 * 7);
    case_value.push_back(32'h0082_0080);
  end
  begin
    case_index.push_back('h100 + 2 * 95);
    case_value.push_back(32'h0080_0082);
  end
  begin
    case_index.push_back('h100 + 2 * 3);
    case_value.push_back(32'h0082_3082);
  end
  begin
    case_index.push_back('h100 + 2 * 60);
    case_value.push_back(32'h3082_0082);
  end
  begin
    case_index.push_back('h101 + 2 * 11);
    case_value.push_back(32'h0800_0031);
  end
  begin
    case_index.push_back('h101 + 2 * 95);
    case_value.push_back(32'h8000_003F);
  end
  foreach (case_index[k]) begin
    int i = case_index[k];
    bit [31:0] good = shadow_img[i];
    wr(16'(word_addr(i)), case_value[k]);
    if (first_refused(shadow_img) != i) fail($sformatf("model does not refuse case %0d", k));
    host_commit(1, i);
    wr(16'(word_addr(i)), good);
  end

  $display("[%0d] cross-word checks", cycle);
  wr(`TK_REG_HM_DEAD_ON, 100);
  wr(`TK_REG_HM_DEAD_OFF, 99);
  host_commit(1, 13);
  wr(`TK_REG_HM_DEAD_OFF, 100);
  wr(`TK_REG_TIME_NOMINAL, 4000);
  wr(`TK_REG_TIME_TOLERANCE, 1000);
  host_commit(1, 8);
  $display("[%0d] nominal plus tolerance past the cycle count", cycle);
  wr(`TK_REG_TIME_NOMINAL, (1 << 27) - 1000);
  if (first_refused(shadow_img) != 8) fail("model does not refuse the tolerance end");
  host_commit(1, 8);
  wr(`TK_REG_TIME_TOLERANCE, 999);
  if (first_refused(shadow_img) != -1) fail("model refuses the last tolerance below 2^27");
  wr(`TK_REG_HM_HOT_OFF, 1000);
  host_commit(0);
  rd_value(`TK_REG_STATUS, v);
  if (v[1]) fail("passing commit left COMMIT_REFUSED set");

  $display("[%0d] corrected and uncorrectable shadow words", cycle);
  wait_scrub_past(2);
  `TB_RAM[2] = `TB_RAM[2] ^ 64'h0000_0000_0000_0100;
  rd_check(`TK_REG_WINDOWS, shadow_img[2]);
  rd_check(`TK_REG_CFG_ECC, 32'h0000_0001);
  wait_scrub_past('h41);
  `TB_RAM['h41] = `TB_RAM['h41] ^ 64'h0000_0000_8000_0001;
  rd_value(16'h1104, v);
  rd_value(`TK_REG_CFG_ECC, v);
  if (v[31:16] != 1 || ecc_faults != 1) fail("uncorrectable read not counted or not raised");
  rd_value(`TK_REG_STATUS, v);
  if (!v[8]) fail("STATUS shadow ECC error not set");
  host_commit(1, 'h41);
  rd_value(`TK_REG_SHADOW_SCRUB, v);
  if (v[31:16] != 0) fail("scrubber reached the word before the check, so the count below is off");
  if (ecc_faults != 2) fail("uncorrectable word in the check not raised");
  wr(16'h1104, 32'h0060_0007);
  host_commit(0);
endtask

// Safe mode entry, refusal in safe mode and exit
task automatic test_safe();
  bit [31:0] safe_img[WORDS];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  wr(16'(`TK_REG_TILE_BASE + 8 * 5), 32'h0082_1082);
  wr(16'(`TK_REG_TILE_BASE + 8 * 7), 32'h2084_0095);
  wr(16'(`TK_REG_TILE_BASE + 8 * 90), 32'h1082_2082);
  wr(`TK_REG_LATENCY, 120);
  wr(`TK_REG_MODE, 2);
  write_random_config(50);
  host_commit(0);

  $display("[%0d] safe request", cycle);
  @(posedge clk);
  #1;
  safe_request = 1;
  begin
    longint request = cycle;
    safe_rise_cycle = -1;
    @(posedge clk);
    #1;
    safe_request = 0;
    wait_commit_idle();
    // Idle engine and nothing in flight: s = r + 1, i = s + 1, d = i + 2
    if (seq_rise != request + 2) fail($sformatf("safe inhibit at r + %0d", seq_rise - request));
    if (seq_flush != request + 4 + 455) fail($sformatf("safe flush at r + %0d", seq_flush - request));
    if (safe_rise_cycle != request + 6)
      fail($sformatf("SAFE_MODE rose at r + %0d, expected d + 2 = r + 6", safe_rise_cycle - request));
  end
  for (int i = 0; i < WORDS; i++) begin
    safe_img[i] = default_img[i];
    if (i >= 'h100 && i < 'h1C0 && i % 2 == 0)
      safe_img[i] = (default_img[i] & ~32'h3000_3000) | (active_img[i] & 32'h3000_3000);
  end
  active_img = safe_img;
  model_safe = 1;
  if (!safe_mode) fail("safe_mode_o not set");
  rd_check(`TK_REG_STATUS, 32'h0000_0004);
  check_outputs("in safe mode");
  check_crc("in safe mode");

  $display("[%0d] refused commit keeps safe mode", cycle);
  wr(`TK_REG_LATENCY, 10);
  host_commit(1, 1);
  if (!safe_mode) fail("refused commit left safe mode");
  wr(`TK_REG_LATENCY, 100);
  host_commit(0);
  if (safe_mode) fail("passing commit did not leave safe mode");

  $display("[%0d] safe request and host commit in one cycle", cycle);
  begin
    int seq_before = seq_count;
    bit [31:0] requested[WORDS];
    wr(`TK_REG_LATENCY, 222);
    requested = shadow_img;
    pulse_safe_at_access = 1;
    fork
      wr(`TK_REG_CTRL, 32'h1);
      begin
        wait (commit_inhibit);
        wait (!commit_inhibit);
        #1;
        if (!safe_mode || cfg_latency != 192) fail("safe load was not the first sequence");
      end
    join
    pulse_safe_at_access = 0;
    wait_commit_idle();
    if (seq_count != seq_before + 2) fail("safe and host requests did not run two sequences");
    active_img = requested;
    model_safe = 0;
    if (safe_mode) fail("host commit after the safe load did not leave safe mode");
    check_outputs("after safe and host");
    check_crc("after safe and host");
  end
endtask

// Global and local resets with accesses in flight
task automatic test_reset();
  do_reset();
  $display("[%0d] access in the first cycle after the global reset", cycle);
  fork
    rd_check(`TK_REG_VERSION, `TK_VERSION_VALUE);
    begin
      while (psel && !pready) begin
        if (pready && dut.init_busy) fail("PREADY during the shadow init");
        @(posedge clk);
        #1;
      end
    end
  join
  if (last_waits < 440) fail("access not held through the shadow init");
  write_random_config(40);
  host_commit(0);

  $display("[%0d] local reset in the middle of a shadow read", cycle);
  fork
    rd_check(`TK_REG_LATENCY, shadow_img[1]);
    begin
      @(posedge clk);
      #1;
      local_rst = 1;
      repeat (16) begin
        @(posedge clk);
        #1;
        if (pready) fail("PREADY high during the local reset");
      end
      local_rst = 0;
    end
  join
  $display("[%0d] access in the first cycle after a local reset", cycle);
  @(posedge clk);
  #1;
  local_rst = 1;
  repeat (16) @(posedge clk);
  #1;
  local_rst = 0;
  rd_check(16'(`TK_REG_TILE_BASE + 4), shadow_img['h101]);
  if (last_waits > 6) fail("shadow read after the local reset waited too long");
  @(posedge clk);
  #1;
  local_rst = 1;
  repeat (16) @(posedge clk);
  #1;
  local_rst = 0;
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  if (last_waits != 1) fail("register read after the local reset did not take one wait state");
  wr(`TK_REG_CTRL, 32'h2);
  nn_hold_written = 1;

  $display("[%0d] local reset in the middle of a commit", cycle);
  write_random_config(20);
  fork
    host_commit(0);
    begin
      wait (commit_inhibit);
      repeat (100) @(posedge clk);
      #1;
      local_rst = 1;
      repeat (16) @(posedge clk);
      #1;
      local_rst = 0;
    end
  join
  rd_check(`TK_REG_CTRL, 32'h2);

  $display("[%0d] global reset in the middle of a commit", cycle);
  write_random_config(20);
  fork
    begin
      wr(`TK_REG_CTRL, 32'h1);
    end
  join
  wait (commit_inhibit);
  repeat (50) @(posedge clk);
  #1;
  do_reset();
  rd_check(`TK_REG_LATENCY, 192);
  check_outputs("after reset in a commit");
  check_crc("after reset in a commit");
endtask

// Flip one copy of an active-set triplet bit
task automatic upset_active(int which, int bit_index);
  case (which % 8)
    0: dut.u_active.g_word[1].g_mapped.u_word.copy0_reg[bit_index%8] ^= 1'b1;
    1: dut.u_active.g_word[2].g_mapped.u_word.copy1_reg[bit_index%24] ^= 1'b1;
    2: dut.u_active.g_word['h40].g_mapped.u_word.copy2_reg[bit_index%23] ^= 1'b1;
    3: dut.u_active.g_word['h63].g_mapped.u_word.copy0_reg[bit_index%32] ^= 1'b1;
    4: dut.u_active.g_word['h85].g_mapped.u_word.copy1_reg[bit_index%32] ^= 1'b1;
    5: dut.u_active.g_word['h100].g_mapped.u_word.copy2_reg[bit_index%24] ^= 1'b1;
    6: dut.u_active.g_word['h1BF].g_mapped.u_word.copy0_reg[bit_index%22] ^= 1'b1;
    default: dut.u_commit.u_control.copy1_reg[bit_index%15] ^= 1'b1;
  endcase
endtask

// Single upsets in the active set and the shadow set
task automatic test_upset();
  int corrected = 0;
  bit [31:0] v, scrubbed;
  bit flipped[int];
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  write_random_config(100);
  host_commit(0);
  $display("[%0d] upsets while idle", cycle);
  for (int k = 0; k < 200; k++) begin
    repeat (20 + below(30)) @(posedge clk);
    #1;
    upset_active(below(8), below(32));
  end
  check_outputs("after idle upsets");
  check_crc("after idle upsets");
  $display("[%0d] upsets during commits and shadow upsets", cycle);
  for (int n = 0; n < 3; n++) begin
    write_random_config(30);
    // Flip each shadow word once at most, because a second flip before the scrubber has
    // corrected the first makes the word uncorrectable, which is beyond a single upset.
    for (int k = 0; k < 4; k++) begin
      int i;
      do i = below(WORDS); while (model_mask(i) == 0 || flipped.exists(i));
      flipped[i] = 1;
      `TB_RAM[i] = `TB_RAM[i] ^ (64'd1 << below(39));
      corrected++;
    end
    fork
      host_commit(0);
      begin
        wait (commit_inhibit);
        for (int k = 0; k < 40; k++) begin
          repeat (10 + below(10)) @(posedge clk);
          #1;
          upset_active(below(7), below(32));
        end
      end
    join
  end
  rd_value(`TK_REG_CFG_ECC, v);
  rd_value(`TK_REG_SHADOW_SCRUB, scrubbed);
  if (v[31:16] != 0 || scrubbed[31:16] != 0 || v[15:0] + scrubbed[15:0] < 16'(corrected))
    fail($sformatf("CFG_ECC %h and SHADOW_SCRUB %h after %0d single upsets", v, scrubbed, corrected));
  if (crc_faults != 0 || ecc_faults != 0) fail("single upsets raised a fault");
endtask

// A voted bit that changes behind the engine is caught by the sweep
task automatic test_crc_fault();
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  host_commit(0);
  repeat (2000) @(posedge clk);
  #1;
  if (crc_faults != 0) fail("CRC fault with a clean active set");
  $display("[%0d] double upset in the LATENCY triplet", cycle);
  allow_view_change = 1;
  expect_crc_fault  = 1;
  crc_fault_cycle = -1;
  dut.u_active.g_word[1].g_mapped.u_word.copy0_reg[0] ^= 1'b1;
  dut.u_active.g_word[1].g_mapped.u_word.copy1_reg[0] ^= 1'b1;
  begin
    longint expected = predict_crc_fault(1, cycle);
    repeat (3 * 448 + 20) @(posedge clk);
    #1;
    if (crc_faults != 1)
      fail($sformatf("%0d CRC faults after a double upset, expected 1", crc_faults));
    else if (crc_fault_cycle != expected)
      fail($sformatf("CFG_CRC raised in cycle %0d, predicted %0d", crc_fault_cycle, expected));
    else $display("[%0d] CFG_CRC raised in the predicted cycle %0d", cycle, expected);
  end
  repeat (2000) @(posedge clk);
  #1;
  if (crc_faults != 1) fail("CRC fault repeated");
  allow_view_change = 0;
  expect_crc_fault  = 0;
  host_commit(0);
  crc_faults = 0;
  repeat (2000) @(posedge clk);
  #1;
  if (crc_faults != 0) fail("CRC fault after the recommit");
endtask

// Seeded random accesses and commits against the model
task automatic test_random();
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  for (int k = 0; k < 1000; k++) begin
    int op = below(100);
    int i;
    do i = below(WORDS); while (model_mask(i) == 0 && below(4) != 0);
    if (op < 45)
      wr(16'(word_addr(i)), (below(10) == 0) ? rand32() : legalize(i, rand32()), model_mask(i
         ) == 0);
    else if (op < 80) rd_check(16'(word_addr(i)), shadow_img[i], model_mask(i) == 0);
    else if (op < 85) begin
      int refused = first_refused(shadow_img);
      host_commit(refused >= 0, (refused >= 0) ? refused : 0, below(3) == 0);
      if (refused >= 0) begin
        $display("[%0d] commit refused at word %0h as predicted", cycle, refused);
        wr(16'(word_addr(refused)), legalize(refused, shadow_img[refused]));
      end else $display("[%0d] commit applied", cycle);
    end else if (op < 90) begin
      @(posedge clk);
      #1;
      mask_request = 1;
      @(posedge clk);
      #1;
      mask_request = 0;
    end else if (op < 95) check_crc("random step");
    else begin
      int t = below(16);
      rd_check(16'(`TK_REG_LINK_BASE + 16 * t + 8), {16'd0, link_seq[16*t+:16]});
    end
    if (k % 250 == 0) $display("[%0d] random step %0d", cycle, k);
  end
  wait_commit_idle();
  check_outputs("end of random run");
  check_crc("end of random run");
endtask
