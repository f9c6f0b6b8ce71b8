// Spike encoder pending count upsets

`include "tk_defs.vh"

module tb_spike_pend;

  localparam N_SPK = `TK_N_TILES + (`TK_LAYERS + 2) * `TK_N_TOWERS;
  localparam PEND_MAX = `TK_PEND_MAX;
  localparam TICK = `TK_TICK;
  localparam DROP_LAG = 3;
  localparam QUIET_CH = 37;
  localparam STORM_CH = 5;

  // The pending counts are a triplet, so one upset in a copy changes no spike and no drop, and
  // raises the mismatch flag for exactly one cycle
  localparam MAX_SPIKE_DIFF = 0;
  localparam MAX_DROP_DIFF = 0;

  // Ticks that the pending counts can act for (three waiting spikes) and a margin
  localparam WATCH_TICKS = 6;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [`TK_TIMEBASE_W-1:0] timebase = '0;
  reg [N_SPK-1:0] spike_in = '0;

  wire spk_valid;
  wire [N_SPK-1:0] spk_vec;
  wire spk_overflow;
  wire spk_held;
  wire [8:0] drop_count;
  wire heartbeat;
  wire tmr_mismatch;

  always #5 clk = ~clk;

  tk_spike_enc #(
      .N_SPK(N_SPK)
  ) u_spike_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (1'b0),
      .settle_i      (1'b0),
      .spike_in_i    (spike_in),
      .timebase_i    (timebase),
      .hold_i        (1'b0),
      .flush_i       (1'b0),
      .spk_valid_o   (spk_valid),
      .spk_vec_o     (spk_vec),
      .spk_overflow_o(spk_overflow),
      .spk_held_o    (spk_held),
      .drop_count_o  (drop_count),
      .heartbeat_o   (heartbeat),
      .tmr_mismatch_o(tmr_mismatch)
  );

  int errors = 0;
  int cyc = 0;
  int mismatch_cycles = 0;
  bit running = 1'b0;
  bit storm = 1'b0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Reference encoder, without upsets
  int pend[N_SPK];
  bit prev_in[N_SPK];
  logic [N_SPK-1:0] ref_vec;
  int ref_drops_at[int];
  longint ref_drops;
  longint dut_drops;
  int spikes_ref[N_SPK];
  int spikes_dut[N_SPK];

  function automatic void ref_cycle(int n);
    bit last;
    bit hit;
    int level;
    last = (n % TICK) == TICK - 1;
    ref_drops_at[n] = 0;
    for (int i = 0; i < N_SPK; i++) begin
      hit = spike_in[i] && !prev_in[i];
      prev_in[i] = spike_in[i];
      level = pend[i] + int'(hit);
      if (last && level > 0) begin
        ref_vec[i] = 1'b1;
        level--;
      end else if (last) begin
        ref_vec[i] = 1'b0;
      end
      if (level > PEND_MAX) begin
        ref_drops++;
        ref_drops_at[n]++;
        level = PEND_MAX;
      end
      pend[i] = level;
    end
  endfunction

  // Drops of the reference that the count has passed on by the drive point of cycle n
  function automatic longint ref_drops_counted(int n);
    longint in_flight;
    in_flight = 0;
    for (int k = n - DROP_LAG; k <= n; k++) begin
      if (ref_drops_at.exists(k)) in_flight += longint'(ref_drops_at[k]);
    end
    return ref_drops - in_flight;
  endfunction

  // Drive cycle n, step the reference and tally both sides
  event cycle_done;

  always @(negedge clk) begin
    if (running) begin
      timebase = 16'(cyc);
      spike_in[STORM_CH] = storm && cyc[0];
      if (spk_valid) begin
        for (int i = 0; i < N_SPK; i++) spikes_dut[i] += int'(spk_vec[i]);
      end
      ref_cycle(cyc);
      if ((cyc % TICK) == TICK - 1) begin
        for (int i = 0; i < N_SPK; i++) spikes_ref[i] += int'(ref_vec[i]);
      end
      ->cycle_done;
    end
  end

  always @(posedge clk) begin
    if (running) begin
      dut_drops <= dut_drops + longint'(drop_count);
      mismatch_cycles <= mismatch_cycles + int'(tmr_mismatch);
      cyc <= cyc + 1;
    end
  end

  task automatic next_cycle();
    @(cycle_done);
  endtask

  // Restart the encoder and the reference from reset
  task automatic restart(bit with_storm);
    running = 1'b0;
    rst_n = 1'b0;
    spike_in = '0;
    storm = with_storm;
    repeat (4) @(posedge clk);
    for (int i = 0; i < N_SPK; i++) begin
      pend[i] = 0;
      prev_in[i] = 1'b0;
      spikes_ref[i] = 0;
      spikes_dut[i] = 0;
    end
    ref_vec = '0;
    ref_drops_at.delete();
    ref_drops = 0;
    dut_drops = 0;
    mismatch_cycles = 0;
    cyc = 0;
    @(negedge clk);
    rst_n   = 1'b1;
    running = 1'b1;
  endtask

  // Flip one bit of one copy of the pending count of a channel, in the current cycle
  task automatic flip_pending(int channel, int bit_index, int copy);
    int index = 2 * channel + bit_index;
    case (copy)
      0: u_spike_enc.u_pend.copy0_reg[index] = ~u_spike_enc.u_pend.copy0_reg[index];
      1: u_spike_enc.u_pend.copy1_reg[index] = ~u_spike_enc.u_pend.copy1_reg[index];
      default: u_spike_enc.u_pend.copy2_reg[index] = ~u_spike_enc.u_pend.copy2_reg[index];
    endcase
  endtask

  // Run a window after the upset and compare spikes and drops with the reference
  task automatic judge(string label, int channel, int upsets);
    int spike_diff;
    longint drop_diff;
    repeat (WATCH_TICKS * TICK) next_cycle();
    spike_diff = spikes_dut[channel] - spikes_ref[channel];
    drop_diff  = dut_drops - ref_drops_counted(cyc);
    $display("spike_pend_upset: %s: spikes %0d, reference %0d, drops %0d, reference %0d", label,
             spikes_dut[channel], spikes_ref[channel], dut_drops, ref_drops_counted(cyc));
    if (spike_diff > MAX_SPIKE_DIFF || spike_diff < -MAX_SPIKE_DIFF) begin
      fail($sformatf(
           "%s: one upset changed %0d spikes of channel %0d, more than %0d",
           label,
           spike_diff,
           channel,
           MAX_SPIKE_DIFF
           ));
    end
    if (drop_diff > MAX_DROP_DIFF || drop_diff < -MAX_DROP_DIFF) begin
      fail($sformatf(
           "%s: one upset left the drop count off by %0d, more than %0d",
           label,
           drop_diff,
           MAX_DROP_DIFF
           ));
    end
    if (mismatch_cycles != upsets) begin
      fail($sformatf(
           "%s: mismatch flag high in %0d cycles, expected %0d", label, mismatch_cycles, upsets));
    end
    for (int i = 0; i < N_SPK; i++) begin
      if (i != channel && spikes_dut[i] != spikes_ref[i]) begin
        fail($sformatf(
             "%s: channel %0d, which was not upset, has %0d spikes, expected %0d",
             label,
             i,
             spikes_dut[i],
             spikes_ref[i]
             ));
      end
    end
  endtask

  // Wait for a cycle in the middle of a tick, where the count is not being emptied
  task automatic to_mid_tick();
    do next_cycle(); while ((cyc % TICK) != TICK / 2);
  endtask

  // Upset one bit of an idle channel's count, then of a storming channel's saturated count
  task automatic run_case(string label, bit with_storm, int channel, int bit_index, int copy);
    restart(with_storm);
    repeat (4 * TICK) next_cycle();
    to_mid_tick();
    if (with_storm && u_spike_enc.pend_reg[2*channel+:2] != 2'(PEND_MAX)) begin
      fail($sformatf(
           "%s: storm count is %0d, not saturated", label, u_spike_enc.pend_reg[2*channel+:2]));
    end
    if (!with_storm && u_spike_enc.pend_reg[2*channel+:2] != 2'd0) begin
      fail($sformatf("%s: idle count is %0d, not empty", label, u_spike_enc.pend_reg[2*channel+:2]
           ));
    end
    $display(
        "spike_pend_upset: %s: flip bit %0d of copy %0d of the pending count of channel %0d at cycle %0d",
        label, bit_index, copy, channel, cyc);
    flip_pending(channel, bit_index, copy);
    judge(label, channel, 1);
  endtask

  initial begin
    $display("spike_pend_upset: %0d spike inputs", N_SPK);

    // Clean runs, which must agree with the reference
    restart(1'b0);
    repeat (8 * TICK) next_cycle();
    to_mid_tick();
    judge("idle, no upset", QUIET_CH, 0);
    restart(1'b1);
    repeat (8 * TICK) next_cycle();
    to_mid_tick();
    judge("storm, no upset", STORM_CH, 0);

    // Low bit of the count, one spike or one hit
    run_case("idle, bit 0", 1'b0, QUIET_CH, 0, 0);
    run_case("storm, bit 0", 1'b1, STORM_CH, 0, 1);

    // High bit of the count, two spikes or two hits
    run_case("idle, bit 1", 1'b0, QUIET_CH, 1, 2);
    run_case("storm, bit 1", 1'b1, STORM_CH, 1, 0);

    if (errors == 0) begin
      $display("PASS spike_pend_upset");
    end else begin
      $display("FAIL spike_pend_upset: %0d errors", errors);
    end
    $finish;
  end

endmodule
