// Shadow scrubber, flop upset and stuck-state tests

`define TB_STUCK_CFG_PATH dut
`include "tb_stuck_cfg.svh"

localparam int SCRUB_WORD_CYCLES = 4;
localparam int SCRUB_SWEEP = WORDS * SCRUB_WORD_CYCLES;
localparam int CODE_BITS = 39;

// Scrubber model, kept from the specification: a word is read in the first
// free cycle at or after its due cycle, judged three cycles later, and a
// corrected word is written back in the first free cycle after that
localparam int SM_READ = 0;
localparam int SM_FLIGHT = 1;
localparam int SM_WRITE = 2;

bit scrub_model_on = 0;
int sm_state = SM_READ;
int sm_index = 0;
longint sm_due = 0;
longint sm_read_at = 0;
longint sm_write_at = -1;
int sm_errors = 0;
bit sm_stale = 0;
bit sm_reported = 0;
int sm_reported_index = 0;
int sm_corrected = 0;
int sm_uncorrectable = 0;
int sm_faults = 0;
int sm_dropped = 0;
int sm_copy_writes = 0;
int sm_visits[WORDS];
bit [CODE_BITS-1:0] word_flips[WORDS];

function automatic int flip_count(bit [CODE_BITS-1:0] flips);
  int count = 0;
  for (int b = 0; b < CODE_BITS; b++) count += flips[b];
  return count;
endfunction

task automatic sm_next(longint due);
  sm_index = (sm_index + 1) % WORDS;
  sm_state = SM_READ;
  sm_due = due;
  sm_stale = 0;
endtask

always @(posedge clk) begin
  bit busy, host_write, scrub_read, scrub_write, expect_read, expect_write, host_hit;
  int host_index, expect_index;
  busy = dut.eng_sh_en || dut.apb_sh_en;
  host_write = dut.apb_sh_en && dut.apb_sh_we;
  host_index = int'(dut.apb_sh_index);
  scrub_read = dut.scrub_sh_en && !dut.scrub_sh_we;
  scrub_write = dut.scrub_sh_en && dut.scrub_sh_we;
  expect_read = 0;
  expect_write = 0;
  expect_index = sm_index;
  host_hit = host_write && host_index == sm_index;
  if (!rst_n) begin
    sm_state = SM_READ;
    sm_index = 0;
    sm_due = 0;
    sm_stale = 0;
    sm_reported = 0;
    sm_corrected = 0;
    sm_uncorrectable = 0;
    sm_faults = 0;
    foreach (word_flips[i]) word_flips[i] = 0;
  end else if (local_rst) begin
    sm_state = SM_READ;
    sm_index = 0;
    sm_due = cycle + 1;
    sm_stale = 0;
  end else begin
    case (sm_state)
      SM_READ: begin
        if (cycle >= sm_due && !busy && !dut.init_busy) begin
          expect_read = 1;
          sm_errors = flip_count(word_flips[sm_index]);
          sm_read_at = cycle;
          sm_visits[sm_index]++;
          sm_state = SM_FLIGHT;
          sm_stale = 0;
        end
      end
      SM_FLIGHT: begin
        if (cycle == sm_read_at + 3) begin
          if (sm_stale || host_hit) begin
            sm_dropped++;
            sm_next(cycle + 1);
          end else if (sm_errors >= 2) begin
            sm_uncorrectable++;
            if (!sm_reported) begin
              sm_reported = 1;
              sm_reported_index = sm_index;
              sm_faults++;
            end
            sm_next(cycle + 1);
          end else if (sm_errors == 1) sm_state = SM_WRITE;
          else sm_next(cycle + 1);
        end else if (host_hit) sm_stale = 1;
      end
      default: begin
        if (sm_stale || host_hit) begin
          sm_dropped++;
          sm_next(cycle + 1);
        end else if (!busy) begin
          expect_write = 1;
          sm_corrected++;
          sm_write_at = cycle;
          word_flips[sm_index] = 0;
          if (commit_inhibit && seq_drained >= 0 && seq_flush < 0) sm_copy_writes++;
          sm_next(cycle + 1);
        end
      end
    endcase
    if (host_write) begin
      word_flips[host_index] = 0;
      if (sm_reported && host_index == sm_reported_index) sm_reported = 0;
    end
    if (scrub_model_on) begin
      if (scrub_read != expect_read || scrub_write != expect_write)
        fail($sformatf(
             "scrubber port: read %0d write %0d, model read %0d write %0d at word %0d",
             scrub_read,
             scrub_write,
             expect_read,
             expect_write,
             sm_index
             ));
      else if ((expect_read || expect_write) && int'(dut.scrub_sh_index) != expect_index)
        fail($sformatf("scrubber port index %0d, model %0d", dut.scrub_sh_index, expect_index));
    end
  end
end

// Flip one bit of a stored shadow word
task automatic flip_bit(int i, int b);
  `TB_RAM[i] = `TB_RAM[i] ^ (64'd1 << b);
  word_flips[i][b] = ~word_flips[i][b];
endtask

// Flip one bit of a word that holds no upset yet, so no word gets two
task automatic flip_clean(int i);
  if (flip_count(word_flips[i]) == 0) flip_bit(i, below(CODE_BITS));
endtask

function automatic int random_mapped();
  int i;
  do i = below(WORDS); while (model_mask(i) == 0);
  return i;
endfunction

// Wait until the model sees the scrubber read word i, then one more cycle
task automatic wait_visit(int i);
  int seen = sm_visits[i];
  while (sm_visits[i] == seen) @(posedge clk);
  #1;
endtask

task automatic check_scrub_counts(string where);
  bit [31:0] v;
  rd_value(`TK_REG_SHADOW_SCRUB, v);
  if (v != {16'(sm_uncorrectable), 16'(sm_corrected)})
    fail($sformatf(
         "%s: SHADOW_SCRUB %h, model %04h%04h", where, v, 16'(sm_uncorrectable), 16'(sm_corrected)
         ));
  if (ecc_faults != sm_faults)
    fail($sformatf("%s: %0d CFG_ECC faults, model %0d", where, ecc_faults, sm_faults));
endtask

// Sweep period, corrections, and two upsets in one word
task automatic test_scrub();
  bit [31:0] v;
  bit [63:0] clean_code;
  longint first, second;
  int k, b1, b2;
  int words[$];
  bit [63:0] codes[$];
  scrub_model_on = 1;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  rd_check(`TK_REG_SHADOW_SCRUB, 0);

  $display("[%0d] sweep period with an idle port", cycle);
  wait_visit(0);
  first = cycle;
  wait_visit(0);
  second = cycle;
  $display("[%0d] word 0 visited at %0d and %0d", cycle, first, second);
  if (second - first != SCRUB_SWEEP)
    fail($sformatf("sweep took %0d cycles, expected %0d", second - first, SCRUB_SWEEP));

  $display("[%0d] single upsets in 16 words", cycle);
  for (int n = 0; n < 16; n++) begin
    bit used;
    do begin
      k = below(WORDS);
      used = 0;
      foreach (words[m]) used |= (words[m] == k);
    end while (used);
    words.push_back(k);
    codes.push_back(`TB_RAM[k]);
    flip_bit(k, below(CODE_BITS));
  end
  repeat (2 * SCRUB_SWEEP + 40) @(posedge clk);
  #1;
  foreach (words[n])
  if (`TB_RAM[words[n]] != codes[n]) fail($sformatf("word %0h not restored", words[n]));
  if (sm_corrected != 16) fail($sformatf("model corrected %0d words, not 16", sm_corrected));
  check_scrub_counts("after single upsets");
  rd_check(`TK_REG_CFG_ECC, 0);

  $display("[%0d] two upsets in one word, one scrub visit apart", cycle);
  k = random_mapped();
  b1 = below(CODE_BITS);
  do b2 = below(CODE_BITS); while (b2 == b1);
  clean_code = `TB_RAM[k];
  wait_visit(k);
  flip_bit(k, b1);
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (`TB_RAM[k] != clean_code) fail("first upset not written back");
  flip_bit(k, b2);
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (`TB_RAM[k] != clean_code) fail("second upset not written back");
  check_scrub_counts("after two separate upsets");
  if (ecc_faults != 0) fail("separate upsets raised a fault");
  rd_check(16'(word_addr(k)), shadow_img[k]);

  $display("[%0d] two upsets in one word between two visits", cycle);
  k = random_mapped();
  clean_code = `TB_RAM[k];
  wait_visit(k);
  flip_bit(k, b1);
  flip_bit(k, b2);
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (sm_uncorrectable != 1 || sm_faults != 1) fail("model missed the double upset");
  if (`TB_RAM[k] != (clean_code ^ (64'd1 << b1) ^ (64'd1 << b2)))
    fail("uncorrectable word was written back");
  check_scrub_counts("after a double upset");
  rd_value(`TK_REG_STATUS, v);
  if (!v[8]) fail("STATUS shadow ECC error not set by the scrubber");
  $display("[%0d] the word is reported once", cycle);
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (sm_uncorrectable != 2) fail("model did not count the second visit");
  check_scrub_counts("after a second visit");
  $display("[%0d] host rewrite rearms the report", cycle);
  wr(16'(word_addr(k)), legalize(k, rand32()));
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  check_scrub_counts("after the rewrite");
  begin
    int other;
    do other = random_mapped(); while (other == k);
    k = other;
  end
  wait_visit(k);
  flip_bit(k, 3);
  flip_bit(k, 20);
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (sm_faults != 2) fail("model did not rearm the report");
  check_scrub_counts("after a second double upset");
  wr(16'(word_addr(k)), legalize(k, rand32()));

  $display("[%0d] host traffic and a commit during the sweep", cycle);
  for (int n = 0; n < 600; n++) begin
    int op = below(10);
    k = random_mapped();
    if (op < 4) wr(16'(word_addr(k)), legalize(k, rand32()));
    else if (op < 8) rd_check(16'(word_addr(k)), shadow_img[k]);
    else if (op < 9) flip_clean(below(WORDS));
    else begin
      repeat (below(40)) @(posedge clk);
      #1;
    end
    if (n == 300) host_commit(0);
  end
  repeat (2 * SCRUB_SWEEP + 200) @(posedge clk);
  #1;
  foreach (word_flips[i]) if (word_flips[i] != 0) fail($sformatf("word %0h left with an upset", i));
  check_scrub_counts("after traffic");
  $display("[%0d] corrected %0d, uncorrectable %0d, dropped %0d", cycle, sm_corrected,
           sm_uncorrectable, sm_dropped);
endtask

// Host write, host read, commit and local reset meeting a scrub of one word
task automatic test_scrub_meet();
  bit [31:0] v, ecc_before;
  int k, dropped_before, corrected_before, drops = 0, write_backs = 0;
  scrub_model_on = 1;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);

  $display("[%0d] host write between the scrub read and its write-back", cycle);
  for (int delay = 0; delay < 8; delay++) begin
    k = random_mapped();
    dropped_before = sm_dropped;
    corrected_before = sm_corrected;
    wait_visit(k);
    flip_bit(k, below(CODE_BITS));
    wait_visit(k);
    repeat (delay) @(posedge clk);
    #1;
    wr(16'(word_addr(k)), legalize(k, rand32()));
    repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
    #1;
    rd_value(`TK_REG_CFG_ECC, ecc_before);
    rd_check(16'(word_addr(k)), shadow_img[k]);
    rd_check(`TK_REG_CFG_ECC, ecc_before);
    drops += sm_dropped - dropped_before;
    write_backs += sm_corrected - corrected_before;
    $display("[%0d] write %0d cycles after the visit: %s", cycle, delay,
             (sm_dropped > dropped_before) ? "write-back dropped" : "write-back done first");
  end
  if (drops == 0 || write_backs == 0) fail("host write never met a pending write-back");
  check_scrub_counts("after host writes");

  $display("[%0d] host read of a word before its write-back", cycle);
  k = random_mapped();
  wait_visit(k);
  flip_bit(k, below(CODE_BITS));
  rd_value(`TK_REG_CFG_ECC, ecc_before);
  rd_check(16'(word_addr(k)), shadow_img[k]);
  rd_check(`TK_REG_CFG_ECC, ecc_before + 1);
  corrected_before = sm_corrected;
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (sm_corrected != corrected_before + 1) fail("read word not written back by the scrubber");
  check_scrub_counts("after the host read");

  // A read that starts a few cycles after the visit is still in flight when the
  // write-back lands, and must return the word of its access cycle
  $display("[%0d] host reads with the write-back landing around them", cycle);
  begin
    int met;
    met = 0;
    for (int delay = 0; delay < 6; delay++) begin
      longint setup;
      longint ready;
      bit expect_count;
      k = random_mapped();
      wait_visit(k);
      flip_bit(k, below(CODE_BITS));
      rd_value(`TK_REG_CFG_ECC, ecc_before);
      corrected_before = sm_corrected;
      wait_visit(k);
      repeat (delay) @(posedge clk);
      #1;
      setup = cycle;
      rd_check(16'(word_addr(k)), shadow_img[k]);
      ready = last_done;
      if (sm_corrected != corrected_before + 1) fail("read word not written back by the scrubber");

      // Count the read only when its setup cycle came before the write-back
      expect_count = sm_write_at > setup;
      if (expect_count && sm_write_at < ready) met++;
      rd_check(`TK_REG_CFG_ECC, ecc_before + 32'(expect_count));
      $display("[%0d] read %0d: setup to write-back %0d cycles, setup to PREADY %0d", cycle, delay,
               sm_write_at - setup, ready - setup);
    end
    if (met == 0) fail("no write-back landed inside a host read");
    $display("[%0d] %0d write-backs landed between a read's setup and its PREADY", cycle, met);
  end
  check_scrub_counts("after reads met by write-backs");

  $display("[%0d] scrub write-backs during a commit check and copy", cycle);
  write_random_config(100);
  for (int n = 0; n < 60; n++) flip_clean(below(WORDS));
  sm_copy_writes = 0;
  window_busy = 1;
  fork
    host_commit(0);
    begin
      wait (commit_inhibit);
      repeat (20) @(posedge clk);
      #1;
      for (int n = 0; n < 120; n++) flip_clean(below(WORDS));
      repeat (40) @(posedge clk);
      #1;
      window_busy = 0;
    end
  join
  $display("[%0d] %0d write-backs landed inside the copy", cycle, sm_copy_writes);
  if (sm_copy_writes == 0) fail("no write-back met the copy");
  repeat (2 * SCRUB_SWEEP + 200) @(posedge clk);
  #1;
  check_scrub_counts("after the commit");

  $display("[%0d] local reset with a write-back pending", cycle);
  k = random_mapped();
  wait_visit(k);
  flip_bit(k, below(CODE_BITS));
  corrected_before = sm_corrected;
  wait_visit(k);
  local_rst = 1;
  repeat (16) @(posedge clk);
  #1;
  local_rst = 0;
  if (flip_count(word_flips[k]) != 1) fail("local reset did not drop the write-back");
  wait_visit(k);
  repeat (SCRUB_WORD_CYCLES + 4) @(posedge clk);
  #1;
  if (flip_count(word_flips[k]) != 0 || sm_corrected != corrected_before + 1)
    fail("word not corrected after the local reset");
  check_scrub_counts("after the local reset");
  rd_value(`TK_REG_SHADOW_SCRUB, v);
  $display("[%0d] SHADOW_SCRUB %h", cycle, v);
endtask

// Illegal scrubber state stops the heartbeat until a local reset
task automatic test_stuck();
  int beats;
  bit [63:0] clean_code;
  int k;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  stuck_expected = 1;
  if (STUCK_UNITS_CFG != 16'(1 << `TK_UNIT_CFG)) fail("STUCK_UNITS_CFG does not name unit CFG");

  $display("[%0d] one copy of the scrubber state made illegal", cycle);
  @(negedge clk);
  dut.u_scrub.u_control.copy1_reg[12:10] = 3'b111;
  beats = 0;
  repeat (100) begin
    @(posedge clk);
    #1;
    beats += heartbeat;
  end
  if (beats < 99) fail($sformatf("heartbeat lost after a single copy upset (%0d beats)", beats));

  $display("[%0d] hook for another unit does nothing", cycle);
  stuck_force_cfg(`TK_UNIT_TRIGGER);
  repeat (20) @(posedge clk);
  #1;
  if (!heartbeat) fail("heartbeat lost after the hook of another unit");

  $display("[%0d] stuck hook", cycle);
  stuck_force_cfg(`TK_UNIT_CFG);
  k = random_mapped();
  clean_code = `TB_RAM[k];
  `TB_RAM[k] = `TB_RAM[k] ^ 64'd4;
  beats = 0;
  repeat (2 * SCRUB_SWEEP) begin
    @(posedge clk);
    #1;
    beats += heartbeat;
    if (dut.scrub_sh_en) fail("stuck scrubber used the shadow port");
  end
  if (beats != 0) fail($sformatf("%0d heartbeats while stuck", beats));
  if (`TB_RAM[k] == clean_code) fail("stuck scrubber corrected a word");
  rd_check(16'(word_addr(k)), shadow_img[k]);

  $display("[%0d] local reset recovers", cycle);
  local_rst = 1;
  repeat (16) @(posedge clk);
  #1;
  local_rst = 0;
  repeat (2) @(posedge clk);
  #1;
  if (!heartbeat) fail("no heartbeat after the local reset");
  beats = 0;
  repeat (2 * SCRUB_SWEEP + 20) begin
    @(posedge clk);
    #1;
    beats += heartbeat;
  end
  if (beats != 2 * SCRUB_SWEEP + 20) fail("heartbeat gaps after the recovery");
  if (`TB_RAM[k] != clean_code) fail("scrubber did not resume after the local reset");
endtask

// Single upsets in the new triplets and the uncorrectable flag pair
task automatic upset_flop(int which);
  int copy = below(3);
  case (which)
    0: begin
      case (copy)
        0: dut.u_commit.u_copy_crc.copy0_reg[below(32)] ^= 1'b1;
        1: dut.u_commit.u_copy_crc.copy1_reg[below(32)] ^= 1'b1;
        default: dut.u_commit.u_copy_crc.copy2_reg[below(32)] ^= 1'b1;
      endcase
    end
    1: begin
      case (copy)
        0: dut.u_active.u_rb_word.copy0_reg[below(32)] ^= 1'b1;
        1: dut.u_active.u_rb_word.copy1_reg[below(32)] ^= 1'b1;
        default: dut.u_active.u_rb_word.copy2_reg[below(32)] ^= 1'b1;
      endcase
    end
    2: begin
      case (copy)
        0: dut.u_commit.u_rb_index.copy0_reg[below(9)] ^= 1'b1;
        1: dut.u_commit.u_rb_index.copy1_reg[below(9)] ^= 1'b1;
        default: dut.u_commit.u_rb_index.copy2_reg[below(9)] ^= 1'b1;
      endcase
    end
    3: begin
      case (copy)
        0: dut.u_sweep.u_control.copy0_reg[below(24)] ^= 1'b1;
        1: dut.u_sweep.u_control.copy1_reg[below(24)] ^= 1'b1;
        default: dut.u_sweep.u_control.copy2_reg[below(24)] ^= 1'b1;
      endcase
    end
    4: begin
      case (copy)
        0: dut.u_scrub.u_control.copy0_reg[below(13)] ^= 1'b1;
        1: dut.u_scrub.u_control.copy1_reg[below(13)] ^= 1'b1;
        default: dut.u_scrub.u_control.copy2_reg[below(13)] ^= 1'b1;
      endcase
    end
    5: begin
      case (copy)
        0: dut.u_scrub.u_report.copy0_reg[below(10)] ^= 1'b1;
        1: dut.u_scrub.u_counts.copy1_reg[below(32)] ^= 1'b1;
        default: dut.u_scrub.u_control.copy2_reg[12:10] = 3'b101;
      endcase
    end
    default: begin
      if (copy == 0) dut.u_shadow.double_reg = 1'b1;
      else dut.u_shadow.double_copy_reg = 1'b1;
    end
  endcase
endtask

task automatic test_flop_upset();
  int upsets = 0;
  scrub_model_on = 1;
  do_reset();
  rd_check(`TK_REG_ID, `TK_ID_VALUE);
  for (int n = 0; n < 4; n++) begin
    $display("[%0d] commit %0d with single upsets in the CRC, read-back, sweep and scrub flops",
             cycle, n);
    write_random_config(40);
    fork
      host_commit(0);
      begin
        wait (commit_inhibit);
        while (commit_inhibit) begin
          repeat (3 + below(5)) @(posedge clk);
          @(negedge clk);
          upset_flop(below(7));
          upsets++;
        end
      end
    join
  end
  $display("[%0d] idle sweeps with upsets", cycle);
  repeat (300) begin
    repeat (10 + below(20)) @(posedge clk);
    @(negedge clk);
    upset_flop(below(7));
    upsets++;
  end
  repeat (3 * WORDS + 20) @(posedge clk);
  #1;
  check_crc("after upsets");
  check_outputs("after upsets");
  check_scrub_counts("after upsets");
  if (crc_faults != 0 || ecc_faults != 0)
    fail($sformatf("%0d upsets raised %0d CRC and %0d ECC faults", upsets, crc_faults, ecc_faults));
  $display("[%0d] %0d upsets, no fault", cycle, upsets);
endtask
