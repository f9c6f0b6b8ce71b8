// Neural path testbench: spike encoder, layer 1 and layer 2

`include "tk_defs.vh"

`ifndef TB_RAM_MEM
`define TB_RAM_MEM u_ram.g_macro.g_slice[0].g_64.u_macro.mem
`endif

module tb_neural;

  localparam N_TILES = `TK_N_TILES;
  localparam N_TOWERS = `TK_N_TOWERS;
  localparam N_SPK = N_TILES + (`TK_LAYERS + 2) * N_TOWERS;
  localparam N_CORES = `TK_N_CORES;
  localparam N_NPC = `TK_N_NPC;
  localparam N_OUT = `TK_N_OUT;
  localparam N_L1 = N_CORES * N_NPC;
  localparam ROWS = `TK_AXONS;
  localparam DW = `TK_ROW_DATA_W;
  localparam WW = `TK_WEIGHT_W;
  localparam AW = `TK_WADDR_IDX_W + `TK_WADDR_ROW_W + 1;
  localparam MAX_CYCLES = 200000;
  localparam DROP_LAG = 3;
  localparam U_ENC = 0;
  localparam U_L1 = 1;
  localparam U_L2 = 2;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg [`TK_TIMEBASE_W-1:0] timebase = '0;
  reg [N_SPK-1:0] spike_in = '0;
  reg hold = 1'b1;
  reg flush = 1'b0;
  reg [2:0] local_rst = '0;
  reg [2:0] settle = '0;
  reg wt_req = 1'b0;
  reg wt_write = 1'b0;
  reg [AW-1:0] wt_addr = '0;
  reg [DW-1:0] wt_wdata = '0;
  reg [N_CORES*16-1:0] cfg_core_threshold;
  reg [N_CORES*16-1:0] cfg_core_reset;
  reg [N_CORES*4-1:0] cfg_core_leak;
  reg [N_CORES*4-1:0] cfg_core_refractory;
  reg [15:0] cfg_l2_threshold = 16'd32;
  reg [15:0] cfg_l2_reset = 16'd0;
  reg [3:0] cfg_l2_leak = 4'd3;
  reg [3:0] cfg_l2_refractory = 4'd2;

  wire spk_valid;
  wire [N_SPK-1:0] spk_vec;
  wire spk_overflow;
  wire spk_held;
  wire [8:0] drop_count;
  wire l1_valid;
  wire [N_L1-1:0] l1_spikes;
  wire [`TK_NNF_W-1:0] l1_flags;
  wire nn_valid;
  wire [N_OUT-1:0] nn_spikes;
  wire [`TK_NNF_W-1:0] nn_flags;
  wire l1_ack;
  wire l1_err;
  wire [DW-1:0] l1_rdata;
  wire [1:0] l1_status;
  wire l2_ack;
  wire l2_err;
  wire [DW-1:0] l2_rdata;
  wire [1:0] l2_status;
  wire [N_CORES-1:0] l1_invalid;
  wire [N_OUT-1:0] l2_invalid;
  wire l1_fault;
  wire l2_fault;
  wire [15:0] l1_corrected;
  wire [15:0] l1_uncorrectable;
  wire [15:0] l2_corrected;
  wire [15:0] l2_uncorrectable;
  wire [2:0] heartbeat;
  wire [2:0] tmr_mismatch;

  always #5 clk = ~clk;

  tk_spike_enc #(
      .N_SPK(N_SPK)
  ) u_spike_enc (
      .clk           (clk),
      .rst_n         (rst_n),
      .local_rst_i   (local_rst[U_ENC]),
      .settle_i      (settle[U_ENC]),
      .spike_in_i    (spike_in),
      .timebase_i    (timebase),
      .hold_i        (hold),
      .flush_i       (flush),
      .spk_valid_o   (spk_valid),
      .spk_vec_o     (spk_vec),
      .spk_overflow_o(spk_overflow),
      .spk_held_o    (spk_held),
      .drop_count_o  (drop_count),
      .heartbeat_o   (heartbeat[U_ENC]),
      .tmr_mismatch_o(tmr_mismatch[U_ENC])
  );

  tk_neuron_l1 #(
      .N_SPK  (N_SPK),
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC)
  ) u_neuron_l1 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .local_rst_i          (local_rst[U_L1]),
      .settle_i             (settle[U_L1]),
      .timebase_i           (timebase),
      .hold_i               (hold),
      .flush_i              (flush),
      .spk_valid_i          (spk_valid),
      .spk_vec_i            (spk_vec),
      .spk_overflow_i       (spk_overflow),
      .spk_held_i           (spk_held),
      .cfg_threshold_i      (cfg_core_threshold),
      .cfg_reset_i          (cfg_core_reset),
      .cfg_leak_i           (cfg_core_leak),
      .cfg_refractory_i     (cfg_core_refractory),
      .wt_req_i             (wt_req),
      .wt_write_i           (wt_write),
      .wt_addr_i            (wt_addr),
      .wt_wdata_i           (wt_wdata),
      .wt_ack_o             (l1_ack),
      .wt_err_o             (l1_err),
      .wt_rdata_o           (l1_rdata),
      .wt_status_o          (l1_status),
      .l1_valid_o           (l1_valid),
      .l1_spikes_o          (l1_spikes),
      .l1_flags_o           (l1_flags),
      .core_invalid_o       (l1_invalid),
      .ecc_fault_o          (l1_fault),
      .corrected_count_o    (l1_corrected),
      .uncorrectable_count_o(l1_uncorrectable),
      .heartbeat_o          (heartbeat[U_L1]),
      .tmr_mismatch_o       (tmr_mismatch[U_L1])
  );

  tk_neuron_l2 #(
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC),
      .N_OUT  (N_OUT)
  ) u_neuron_l2 (
      .clk                  (clk),
      .rst_n                (rst_n),
      .local_rst_i          (local_rst[U_L2]),
      .settle_i             (settle[U_L2]),
      .timebase_i           (timebase),
      .hold_i               (hold),
      .flush_i              (flush),
      .l1_valid_i           (l1_valid),
      .l1_spikes_i          (l1_spikes),
      .l1_flags_i           (l1_flags),
      .cfg_threshold_i      (cfg_l2_threshold),
      .cfg_reset_i          (cfg_l2_reset),
      .cfg_leak_i           (cfg_l2_leak),
      .cfg_refractory_i     (cfg_l2_refractory),
      .wt_req_i             (wt_req),
      .wt_write_i           (wt_write),
      .wt_addr_i            (wt_addr),
      .wt_wdata_i           (wt_wdata),
      .wt_ack_o             (l2_ack),
      .wt_err_o             (l2_err),
      .wt_rdata_o           (l2_rdata),
      .wt_status_o          (l2_status),
      .nn_valid_o           (nn_valid),
      .nn_spikes_o          (nn_spikes),
      .nn_flags_o           (nn_flags),
      .out_invalid_o        (l2_invalid),
      .ecc_fault_o          (l2_fault),
      .corrected_count_o    (l2_corrected),
      .uncorrectable_count_o(l2_uncorrectable),
      .heartbeat_o          (heartbeat[U_L2]),
      .tmr_mismatch_o       (tmr_mismatch[U_L2])
  );

  // Membranes and refractory counts of the design
  wire [15:0] dut_v1[N_L1];
  wire [3:0] dut_rc1[N_L1];
  wire [15:0] dut_v2[N_OUT];
  wire [3:0] dut_rc2[N_OUT];

  for (genvar gc = 0; gc < N_CORES; gc++) begin : g_tap_core
    for (genvar gi = 0; gi < N_NPC; gi++) begin : g_tap_neuron
      assign dut_v1[gc*N_NPC+gi] =
          u_neuron_l1.g_core[gc].u_core.g_neuron[gi].u_update.membrane_reg;
      assign dut_rc1[gc*N_NPC+gi] = u_neuron_l1.g_core[gc].u_core.g_neuron[gi].u_update.refr_reg;
    end
  end

  for (genvar gn = 0; gn < N_OUT; gn++) begin : g_tap_out
    assign dut_v2[gn]  = u_neuron_l2.g_out[gn].u_out.u_update.membrane_reg;
    assign dut_rc2[gn] = u_neuron_l2.g_out[gn].u_out.u_update.refr_reg;
  end

  // Seeded generator
  int unsigned seed = 1;
  int unsigned rng_state;

  function automatic int unsigned rnd();
    rng_state ^= rng_state << 13;
    rng_state ^= rng_state >> 17;
    rng_state ^= rng_state << 5;
    return rng_state;
  endfunction

  int errors = 0;
  int cyc = -8;

  task automatic fail(string msg);
    errors++;
    if (errors < 12) $display("ERROR cycle %0d: %s", cyc, msg);
  endtask

  // Reference weights
  logic [DW-1:0] l1_row[N_CORES][ROWS];
  logic [DW-1:0] l2_row[N_OUT][N_CORES];
  int l2_excluded_from[N_OUT][N_CORES];
  int l2_excluded_until[N_OUT][N_CORES];

  // Per-cycle record of the controls
  bit hold_at[MAX_CYCLES];
  bit flush_at[MAX_CYCLES];
  bit lrst_at[3][MAX_CYCLES];
  bit settle_at[3][MAX_CYCLES];

  // Reference encoder state
  int pend[N_SPK];
  bit prev_in[N_SPK];
  bit overflow_run = 0;
  bit held_run = 0;
  logic [N_SPK-1:0] ref_s[int];
  bit ref_overflow[int];
  bit ref_enc_held[int];
  longint ref_drops = 0;
  int ref_drops_at[MAX_CYCLES];
  longint dut_drops = 0;
  int overflow_ticks = 0;

  function automatic void ref_encoder_cycle(int n);
    bit quiet;
    bit last;
    int a;
    logic [N_SPK-1:0] s;
    bit hit;
    quiet = hold || flush || local_rst[U_ENC] || settle[U_ENC];
    last = (n % 16) == 15;
    s = '0;
    for (int i = 0; i < N_SPK; i++) begin
      hit = spike_in[i] && !prev_in[i];
      prev_in[i] = spike_in[i];
      a = pend[i] + int'(hit);
      if (last && a > 0 && !quiet) begin
        s[i] = 1'b1;
        a--;
      end
      if (a > 3 && !quiet) begin
        ref_drops++;
        ref_drops_at[n]++;
        overflow_run = 1;
        a = 3;
      end
      pend[i] = quiet ? 0 : a;
    end
    held_run = held_run || hold || local_rst[U_ENC] || settle[U_ENC];
    if (last) begin
      ref_s[n/16] = s;
      ref_overflow[n/16] = overflow_run;
      ref_enc_held[n/16] = held_run;
      if (overflow_run) overflow_ticks++;
      overflow_run = 0;
      held_run = 0;
    end
  endfunction

  // Drops that have left the count pipeline by the current cycle
  function automatic longint ref_drops_counted();
    longint in_flight;
    in_flight = 0;
    for (int n = cyc - DROP_LAG; n <= cyc; n++) if (n >= 0) in_flight += longint'(ref_drops_at[n]);
    return ref_drops - in_flight;
  endfunction

  // Reference neurons
  int v1[N_L1];
  int rc1[N_L1];
  bit s1[int][N_L1];
  int v2[N_OUT];
  int rc2[N_OUT];
  bit held1[int];
  bit uncorr2[int];
  bit invalid2[int];

  function automatic bit any_in(int unit_index, int first, int last_cycle, bit use_hold,
                                bit use_init);
    for (int n = first; n <= last_cycle; n++) begin
      if (n < 0) return 1;
      if (use_init && n < 20) return 1;
      if (use_hold && hold_at[n]) return 1;
      if (lrst_at[unit_index][n] || settle_at[unit_index][n]) return 1;
    end
    return 0;
  endfunction

  function automatic bit any_flush(int first, int last_cycle);
    for (int n = first; n <= last_cycle; n++) begin
      if (n >= 0 && flush_at[n]) return 1;
    end
    return 0;
  endfunction

  function automatic int wt(logic [DW-1:0] row, int i);
    logic signed [WW-1:0] w;
    w = row[`TK_SRC_W+WW*i+:WW];
    return int'(w);
  endfunction

  function automatic void neuron_step(inout int v, inout int rc, output bit spike, input int in_sum,
                                     input int leak, input int thr, input int rst_v, input int refr,
                                     input bit held);
    int t;
    int vp;
    t  = v - (v >>> leak) + in_sum;
    vp = (t > 32767) ? 32767 : ((t < -32768) ? -32768 : t);
    if (held) begin
      v = 0;
      rc = 0;
      spike = 0;
    end else if (rc > 0) begin
      rc--;
      v = rst_v;
      spike = 0;
    end else if (vp >= thr) begin
      spike = 1;
      v = rst_v;
      rc = refr;
    end else begin
      v = vp;
      spike = 0;
    end
  endfunction

  // Layer 1 of tick k, updated at cycle 16k + 37. A flush from 16k + 16 on holds it.
  function automatic void ref_layer1(int k);
    int u;
    int in_sum;
    int src;
    bit held;
    bit sp;
    logic [N_SPK-1:0] s;
    u = 16 * k + 37;
    s = ref_s.exists(k) ? ref_s[k] : '0;
    held = (ref_enc_held.exists(k) ? ref_enc_held[k] : 1'b1) || any_in(U_L1, 16 * k + 18, u, 1, 1) ||
        any_flush(16 * k + 16, u);
    held1[k] = held;
    for (int c = 0; c < N_CORES; c++) begin
      for (int i = 0; i < N_NPC; i++) begin
        in_sum = 0;
        for (int j = 0; j < ROWS; j++) begin
          src = int'(l1_row[c][j][`TK_SRC_W-1:0]);
          if (src < N_SPK && s[src]) in_sum += wt(l1_row[c][j], i);
        end
        neuron_step(v1[c*N_NPC+i], rc1[c*N_NPC+i], sp, in_sum, int'(cfg_core_leak[c*4+:4]),
                    int'($signed(cfg_core_threshold[c*16+:16])), int'($signed(
                    cfg_core_reset[c*16+:16])), int'(cfg_core_refractory[c*4+:4]), held);
        s1[k][c*N_NPC+i] = sp;
      end
    end
  endfunction

  // Layer 2 of tick k, updated at cycle 16k + 57. A flush from 16k + 38 on holds it.
  function automatic void ref_layer2(int k, output logic [N_OUT-1:0] spikes,
                                     output logic [3:0] flags);
    int u;
    int in_sum;
    bit held;
    bit sp;
    bit uncorr;
    bit invalid;
    u = 16 * k + 57;
    held = held1[k] || any_in(U_L2, 16 * k + 38, u, 1, 1) || any_flush(16 * k + 38, u);
    uncorr = 0;
    invalid = 0;
    for (int n = 0; n < N_OUT; n++) begin
      in_sum = 0;
      for (int c = 0; c < N_CORES; c++) begin
        if (l2_excluded_from[n][c] <= k && k < l2_excluded_until[n][c]) begin
          uncorr  = 1;
          invalid = 1;
          continue;
        end
        for (int i = 0; i < N_NPC; i++) begin
          if (s1[k][c*N_NPC+i]) in_sum += wt(l2_row[n][c], i);
        end
      end
      neuron_step(v2[n], rc2[n], sp, in_sum, int'(cfg_l2_leak), int'($signed(cfg_l2_threshold)),
                  int'($signed(cfg_l2_reset)), int'(cfg_l2_refractory), held);
      spikes[n] = sp;
    end
    flags = '0;
    flags[`TK_NNF_OVERFLOW] = ref_overflow.exists(k) ? ref_overflow[k] : 1'b0;
    flags[`TK_NNF_UNCORR] = uncorr;
    flags[`TK_NNF_INVALID] = invalid;
    flags[`TK_NNF_HELD] = held;
  endfunction

  // Compare the membranes with the reference just after an update
  int membrane_checks = 0;

  task automatic check_membranes(int layer, int k);
    int bad;
    bit cleared;
    bad = 0;
    if (layer == 0) begin
      for (int b = 0; b < N_L1; b++) begin
        if (int'($signed(dut_v1[b])) != v1[b] || int'(dut_rc1[b]) != rc1[b]) bad++;
      end
    end else begin
      // A clear after the update at 16k + 57 already shows at the handover
      cleared = 1'b0;
      for (int n = 16 * k + 58; n < 16 * k + 60; n++) begin
        if (hold_at[n] || flush_at[n] || lrst_at[U_L2][n]) cleared = 1'b1;
      end
      for (int b = 0; b < N_OUT; b++) begin
        if (cleared ? (dut_v2[b] != '0 || dut_rc2[b] != '0) :
            (int'($signed(dut_v2[b])) != v2[b] || int'(dut_rc2[b]) != rc2[b]))
          bad++;
      end
    end
    if (bad != 0) fail($sformatf("layer %0d tick %0d: %0d membranes differ", layer + 1, k, bad));
    membrane_checks++;
  endtask

  // Checks of the handovers
  int l1_checked = 0;
  int nn_checked = 0;
  int nn_spike_count = 0;
  int held_ticks_seen = 0;
  int fault_pulses = 0;

  task automatic check_outputs(int n);
    int k;
    logic [N_OUT-1:0] exp_spikes;
    logic [3:0] exp_flags;
    logic [N_L1-1:0] exp_l1;
    if (n >= 0 && (n % 16) == 6 && n >= 38) begin
      k = (n - 38) / 16;
      ref_layer1(k);
      for (int b = 0; b < N_L1; b++) exp_l1[b] = s1[k][b];
      if (!l1_valid) fail($sformatf("l1_valid missing for tick %0d", k));
      if (l1_spikes !== exp_l1) fail($sformatf("layer-1 spikes of tick %0d differ", k));
      check_membranes(0, k);
      if (l1_flags[`TK_NNF_HELD] !== held1[k]) fail($sformatf("layer-1 held flag of tick %0d", k));
      if (l1_flags[`TK_NNF_OVERFLOW] !== (ref_overflow.exists(k) ? ref_overflow[k] : 1'b0)) begin
        fail($sformatf("layer-1 overflow flag of tick %0d", k));
      end
      l1_checked++;
    end else if (l1_valid) begin
      fail("l1_valid off its phase");
    end
    if (n >= 60 && (n - 60) % 16 == 0) begin
      k = (n - 60) / 16;
      ref_layer2(k, exp_spikes, exp_flags);
      if (!nn_valid) fail($sformatf("nn_valid missing at 16k + 60 for tick %0d", k));
      if (nn_spikes !== exp_spikes || nn_flags !== exp_flags) begin
        fail($sformatf(
             "tick %0d: spikes %h/%h flags %b/%b", k, nn_spikes, exp_spikes, nn_flags, exp_flags));
      end
      check_membranes(1, k);
      if (exp_flags[`TK_NNF_HELD]) held_ticks_seen++;
      nn_spike_count += $countones(nn_spikes);
      nn_checked++;
    end else if (nn_valid) begin
      fail("nn_valid off cycle 16k + 60");
    end
  endtask

  // Input stimulus modes
  int density = 0;
  int storm_inputs = 0;
  int lrst_left[3] = '{0, 0, 0};
  int settle_left[3] = '{0, 0, 0};

  // Count beats, mismatch pulses and unheld handovers of each unit
  int beats[3] = '{0, 0, 0};
  int mismatch_pulses[3] = '{0, 0, 0};
  bit [2:0] unheld_seen;
  bit checks_off = 1'b0;

  always @(posedge clk) begin
    if (rst_n) begin
      for (int u = 0; u < 3; u++) if (heartbeat[u]) beats[u]++;
      for (int u = 0; u < 3; u++) if (tmr_mismatch[u]) mismatch_pulses[u]++;
      if (spk_valid && !spk_held) unheld_seen[U_ENC] = 1'b1;
      if (l1_valid && !l1_flags[`TK_NNF_HELD]) unheld_seen[U_L1] = 1'b1;
      if (nn_valid && !nn_flags[`TK_NNF_HELD]) unheld_seen[U_L2] = 1'b1;
    end
  end

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES - 2) begin
      $display("FAIL neural: watchdog at cycle %0d", cyc);
      $finish(1);
    end
    if (rst_n) begin
      dut_drops <= dut_drops + longint'(drop_count);

      // Match each cycle's drops as they leave the three stages of the count
      if (!checks_off && int'(drop_count) != (cyc >= DROP_LAG ? ref_drops_at[cyc-DROP_LAG] : 0))
        fail($sformatf("%0d drops counted for cycle %0d, expected %0d", drop_count,
                       cyc - DROP_LAG, cyc >= DROP_LAG ? ref_drops_at[cyc-DROP_LAG] : 0));
      if (l1_fault || l2_fault) fault_pulses <= fault_pulses + 1;
    end
  end

  // Controls set by the test, applied at the start of the next cycle
  bit hold_s = 1'b1;
  bit flush_s = 1'b0;
  bit wt_req_s = 1'b0;
  bit wt_write_s = 1'b0;
  logic [AW-1:0] wt_addr_s = '0;
  logic [DW-1:0] wt_wdata_s = '0;
  bit running = 1'b0;
  event cycle_done;

  // Drive cycle n, run the reference encoder and check the outputs
  always @(negedge clk) begin
    if (running) begin
      timebase = 16'(cyc);
      hold = hold_s;
      flush = flush_s;
      wt_req = wt_req_s;
      wt_write = wt_write_s;
      wt_addr = wt_addr_s;
      wt_wdata = wt_wdata_s;
      for (int i = 0; i < N_SPK; i++) begin
        if (i < storm_inputs) begin
          spike_in[i] = cyc[0];
        end else begin
          spike_in[i] = (rnd() % 1000) < density;
        end
      end
      for (int u = 0; u < 3; u++) begin
        local_rst[u] = lrst_left[u] > 0;
        settle[u] = settle_left[u] > 0;
        if (lrst_left[u] > 0) lrst_left[u]--;
        if (settle_left[u] > 0) settle_left[u]--;
      end
      if (cyc >= 0) begin
        hold_at[cyc]  = hold;
        flush_at[cyc] = flush;
        for (int u = 0; u < 3; u++) begin
          lrst_at[u][cyc]   = local_rst[u];
          settle_at[u][cyc] = settle[u];
        end
        ref_encoder_cycle(cyc);
        if (!checks_off) check_outputs(cyc);
      end
      ->cycle_done;
    end
  end

  task automatic next_cycle();
    @(cycle_done);
  endtask

  task automatic run_ticks(int n);
    repeat (16 * n) next_cycle();
  endtask

  // Host access as the configuration unit drives it
  int last_ack_cycle = 0;

  task automatic wt_access(bit write, int layer, int index, int row, logic [DW-1:0] data,
                           output bit err, output logic [DW-1:0] rdata, output logic [1:0] status);
    int waited;
    wt_req_s = 1'b1;
    wt_write_s = write;
    wt_addr_s = AW'((layer << 10) | (index << 6) | row);
    wt_wdata_s = data;
    waited = 0;
    do begin
      next_cycle();
      waited++;
      if (layer == 0 && l2_ack) fail("layer 2 acknowledged a layer-1 access");
      if (layer == 1 && l1_ack) fail("layer 1 acknowledged a layer-2 access");
    end while (!(layer == 0 ? l1_ack : l2_ack) && waited < 100);
    if (waited >= 100) fail("weight access never acknowledged");
    if (write && waited > 40) fail($sformatf("weight write took %0d cycles", waited));
    last_ack_cycle = cyc;
    err = layer == 0 ? l1_err : l2_err;
    rdata = layer == 0 ? l1_rdata : l2_rdata;
    status = layer == 0 ? l1_status : l2_status;
    wt_req_s = 1'b0;
    next_cycle();
  endtask

  function automatic logic [DW-1:0] random_row(int src_range);
    logic [DW-1:0] r;
    r = '0;
    r[`TK_SRC_W-1:0] = 8'(rnd() % src_range);
    for (int i = 0; i < 8; i++) r[`TK_SRC_W+WW*i+:WW] = 6'(int'(rnd() % 40) - 14);
    return r;
  endfunction

  // Flip bits of a stored layer-2 row
  task automatic flip_l2(int n, int r, int b0, int b1);
    logic [63:0] word;
    case (n)
      3: word = u_neuron_l2.g_out[3].u_out.u_bank.`TB_RAM_MEM[r];
      default: word = u_neuron_l2.g_out[5].u_out.u_bank.`TB_RAM_MEM[r];
    endcase
    word[b0] = ~word[b0];
    if (b1 >= 0) word[b1] = ~word[b1];
    case (n)
      3: u_neuron_l2.g_out[3].u_out.u_bank.`TB_RAM_MEM[r] = word;
      default: u_neuron_l2.g_out[5].u_out.u_bank.`TB_RAM_MEM[r] = word;
    endcase
  endtask

  task automatic flip_l1(int c, int j, int b0);
    logic [63:0] word;
    case (j & 3)
      0: word = u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.`TB_RAM_MEM[j>>2];
      1: word = u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.`TB_RAM_MEM[j>>2];
      2: word = u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.`TB_RAM_MEM[j>>2];
      default: word = u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.`TB_RAM_MEM[j>>2];
    endcase
    word[b0] = ~word[b0];
    case (j & 3)
      0: u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.`TB_RAM_MEM[j>>2] = word;
      1: u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.`TB_RAM_MEM[j>>2] = word;
      2: u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.`TB_RAM_MEM[j>>2] = word;
      default: u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.`TB_RAM_MEM[j>>2] = word;
    endcase
  endtask

  // Decoded row register, write-back load and gate of layer-1 core 2, by bank
`define TB_L1_BANK(b) u_neuron_l1.g_core[2].u_core.g_bank[b].u_bank

  function automatic bit l1_scrub_load(int b);
    case (b)
      0: return `TB_L1_BANK(0).scrub_load;
      1: return `TB_L1_BANK(1).scrub_load;
      2: return `TB_L1_BANK(2).scrub_load;
      default: return `TB_L1_BANK(3).scrub_load;
    endcase
  endfunction

  function automatic bit l1_active(int b);
    return u_neuron_l1.g_core[2].u_core.bank_active[b];
  endfunction

  task automatic flip_l1_decoded(int b, int bit_index);
    case (b)
      0: `TB_L1_BANK(0).data_reg[bit_index] = ~`TB_L1_BANK(0).data_reg[bit_index];
      1: `TB_L1_BANK(1).data_reg[bit_index] = ~`TB_L1_BANK(1).data_reg[bit_index];
      2: `TB_L1_BANK(2).data_reg[bit_index] = ~`TB_L1_BANK(2).data_reg[bit_index];
      default: `TB_L1_BANK(3).data_reg[bit_index] = ~`TB_L1_BANK(3).data_reg[bit_index];
    endcase
  endtask

  // Flip one bit of one copy of a triplet, chosen by r
`define TB_FLIP(path, r) \
    case ((r) % 3) \
      0: path.copy0_reg = path.copy0_reg ^ (1 << (((r) / 3) % $bits(path.copy0_reg))); \
      1: path.copy1_reg = path.copy1_reg ^ (1 << (((r) / 3) % $bits(path.copy1_reg))); \
      default: path.copy2_reg = path.copy2_reg ^ (1 << (((r) / 3) % $bits(path.copy2_reg))); \
    endcase

  // Membrane or refractory triplet of one of four layer-1 neurons, chosen by r
  task automatic upset_l1_state(int unsigned r, bit refractory);
    int unsigned rest;
    rest = r / 4;
    if (refractory) begin
      case (r % 4)
        0: `TB_FLIP(u_neuron_l1.g_core[0].u_core.g_neuron[0].u_update.u_refractory, rest)
        1: `TB_FLIP(u_neuron_l1.g_core[5].u_core.g_neuron[3].u_update.u_refractory, rest)
        2: `TB_FLIP(u_neuron_l1.g_core[10].u_core.g_neuron[6].u_update.u_refractory, rest)
        default: `TB_FLIP(u_neuron_l1.g_core[15].u_core.g_neuron[7].u_update.u_refractory, rest)
      endcase
    end else begin
      case (r % 4)
        0: `TB_FLIP(u_neuron_l1.g_core[0].u_core.g_neuron[0].u_update.u_membrane, rest)
        1: `TB_FLIP(u_neuron_l1.g_core[5].u_core.g_neuron[3].u_update.u_membrane, rest)
        2: `TB_FLIP(u_neuron_l1.g_core[10].u_core.g_neuron[6].u_update.u_membrane, rest)
        default: `TB_FLIP(u_neuron_l1.g_core[15].u_core.g_neuron[7].u_update.u_membrane, rest)
      endcase
    end
  endtask

  // Membrane or refractory triplet of one of four layer-2 neurons, chosen by r
  task automatic upset_l2_state(int unsigned r, bit refractory);
    int unsigned rest;
    rest = r / 4;
    if (refractory) begin
      case (r % 4)
        0: `TB_FLIP(u_neuron_l2.g_out[0].u_out.u_update.u_refractory, rest)
        1: `TB_FLIP(u_neuron_l2.g_out[4].u_out.u_update.u_refractory, rest)
        2: `TB_FLIP(u_neuron_l2.g_out[9].u_out.u_update.u_refractory, rest)
        default: `TB_FLIP(u_neuron_l2.g_out[15].u_out.u_update.u_refractory, rest)
      endcase
    end else begin
      case (r % 4)
        0: `TB_FLIP(u_neuron_l2.g_out[0].u_out.u_update.u_membrane, rest)
        1: `TB_FLIP(u_neuron_l2.g_out[4].u_out.u_update.u_membrane, rest)
        2: `TB_FLIP(u_neuron_l2.g_out[9].u_out.u_update.u_membrane, rest)
        default: `TB_FLIP(u_neuron_l2.g_out[15].u_out.u_update.u_membrane, rest)
      endcase
    end
  endtask

  // Sequencer, per-tick flag and core parameter triplets, returning the unit upset
  localparam N_CONTROL = 38;

  task automatic upset_control(int target, int unsigned r, output int unit);
    unit = target < 4 ? U_ENC : ((target < 15 || target == 26) ? U_L1 : U_L2);
    if (target == 28) unit = U_ENC;
    if (target == 29 || target == 31 || target == 32 || target == 35 || target == 37) unit = U_L1;
    case (target)
      31: upset_l1_state(r, 1'b0);
      32: upset_l1_state(r, 1'b1);
      33: upset_l2_state(r, 1'b0);
      34: upset_l2_state(r, 1'b1);
      35: `TB_FLIP(u_neuron_l1.u_invalid, r)
      36: `TB_FLIP(u_neuron_l2.u_invalid, r)
      37: `TB_FLIP(u_neuron_l1.g_core[12].u_core.u_threshold, r)
      28: `TB_FLIP(u_spike_enc.u_mismatch, r)
      29: `TB_FLIP(u_neuron_l1.u_mismatch, r)
      30: `TB_FLIP(u_neuron_l2.u_mismatch, r)
      26: `TB_FLIP(u_neuron_l1.g_core[5].u_core.u_phase, r)
      27: `TB_FLIP(u_neuron_l2.g_out[9].u_out.u_phase, r)
      0: `TB_FLIP(u_spike_enc.u_phase, r)
      1: `TB_FLIP(u_spike_enc.u_last, r)
      2: `TB_FLIP(u_spike_enc.u_run, r)
      3: `TB_FLIP(u_spike_enc.u_output, r)
      4: `TB_FLIP(u_neuron_l1.u_phase, r)
      5: `TB_FLIP(u_neuron_l1.u_schedule, r)
      6: `TB_FLIP(u_neuron_l1.u_in_flags, r)
      7: `TB_FLIP(u_neuron_l1.u_tick_in_flags, r)
      8: `TB_FLIP(u_neuron_l1.u_flush_delay, r)
      9: `TB_FLIP(u_neuron_l1.u_held, r)
      10: `TB_FLIP(u_neuron_l1.u_uncorr, r)
      11: `TB_FLIP(u_neuron_l1.u_primed, r)
      12: `TB_FLIP(u_neuron_l1.u_output, r)
      13: `TB_FLIP(u_neuron_l1.u_increment, r)
      14: `TB_FLIP(u_neuron_l1.u_init_count, r)
      15: `TB_FLIP(u_neuron_l2.u_phase, r)
      16: `TB_FLIP(u_neuron_l2.u_schedule, r)
      17: `TB_FLIP(u_neuron_l2.u_in_flags, r)
      18: `TB_FLIP(u_neuron_l2.u_tick_in_flags, r)
      19: `TB_FLIP(u_neuron_l2.u_held, r)
      20: `TB_FLIP(u_neuron_l2.u_uncorr, r)
      21: `TB_FLIP(u_neuron_l2.u_tick_flags, r)
      22: `TB_FLIP(u_neuron_l2.u_primed, r)
      23: `TB_FLIP(u_neuron_l2.u_output, r)
      24: `TB_FLIP(u_neuron_l2.u_increment, r)
      default: `TB_FLIP(u_neuron_l2.u_init_count, r)
    endcase
  endtask

  // Port, memory port and write-back registers of layer-1 core 2 and layer-2 output 3. The
  // triplets return their unit; the code words (write word, held host row, held write-back)
  // return -1, as they raise no mismatch.
  localparam N_PORT = 14;

  task automatic upset_port(int target, int unsigned r, output int unit);
    int b;
    b = int'((r / 3) % 63);
    unit = (target < 7) ? U_L1 : U_L2;
    case (target)
      0: `TB_FLIP(u_neuron_l1.u_port.u_state, r)
      1: `TB_FLIP(u_neuron_l1.u_port.u_request, r)
      2: begin
        case (r % 4)
          0: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.u_port, r / 4)
          1: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.u_port, r / 4)
          2: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.u_port, r / 4)
          default: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.u_port, r / 4)
        endcase
      end
      3: begin
        case (r % 4)
          0: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.u_scrub, r / 4)
          1: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.u_scrub, r / 4)
          2: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.u_scrub, r / 4)
          default: `TB_FLIP(u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.u_scrub, r / 4)
        endcase
      end
      4: begin
        u_neuron_l1.u_port.code_reg[b] = ~u_neuron_l1.u_port.code_reg[b];
        unit = -1;
      end
      5: begin
        case (r % 4)
          0: u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.wdata_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.wdata_reg[b];
          1: u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.wdata_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.wdata_reg[b];
          2: u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.wdata_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.wdata_reg[b];
          default: u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.wdata_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.wdata_reg[b];
        endcase
        unit = -1;
      end
      6: begin
        case (r % 4)
          0: u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.scrub_code_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[0].u_bank.scrub_code_reg[b];
          1: u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.scrub_code_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[1].u_bank.scrub_code_reg[b];
          2: u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.scrub_code_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[2].u_bank.scrub_code_reg[b];
          default: u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.scrub_code_reg[b] =
                ~u_neuron_l1.g_core[2].u_core.g_bank[3].u_bank.scrub_code_reg[b];
        endcase
        unit = -1;
      end
      7: `TB_FLIP(u_neuron_l2.u_port.u_state, r)
      8: `TB_FLIP(u_neuron_l2.u_port.u_request, r)
      9: `TB_FLIP(u_neuron_l2.g_out[3].u_out.u_bank.u_port, r)
      10: `TB_FLIP(u_neuron_l2.g_out[3].u_out.u_bank.u_scrub, r)
      11: begin
        u_neuron_l2.u_port.code_reg[b] = ~u_neuron_l2.u_port.code_reg[b];
        unit = -1;
      end
      12: begin
        u_neuron_l2.g_out[3].u_out.u_bank.wdata_reg[b] =
            ~u_neuron_l2.g_out[3].u_out.u_bank.wdata_reg[b];
        unit = -1;
      end
      default: begin
        u_neuron_l2.g_out[3].u_out.u_bank.scrub_code_reg[b] =
            ~u_neuron_l2.g_out[3].u_out.u_bank.scrub_code_reg[b];
        unit = -1;
      end
    endcase
  endtask

  initial begin
    bit err;
    logic [DW-1:0] rdata;
    logic [1:0] status;
    logic [DW-1:0] data;
    int k;
    int a;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h2545_F491 ^ seed;
    $display("neural: seed %0d", seed);
    for (int i = 0; i < N_SPK; i++) begin
      pend[i] = 0;
      prev_in[i] = 0;
    end
    for (int i = 0; i < N_L1; i++) begin
      v1[i]  = 0;
      rc1[i] = 0;
    end
    for (int n = 0; n < N_OUT; n++) begin
      v2[n]  = 0;
      rc2[n] = 0;
      for (int c = 0; c < N_CORES; c++) begin
        l2_row[n][c] = '0;
        l2_excluded_from[n][c] = 1 << 30;
        l2_excluded_until[n][c] = 1 << 30;
      end
    end
    for (int c = 0; c < N_CORES; c++) begin
      for (int j = 0; j < ROWS; j++) l1_row[c][j] = '0;
      cfg_core_threshold[c*16+:16] = 16'(20 + rnd() % 60);
      cfg_core_reset[c*16+:16] = 16'(int'(rnd() % 20) - 10);
      cfg_core_leak[c*4+:4] = 4'(rnd() % 6);
      cfg_core_refractory[c*4+:4] = 4'(rnd() % 3);
    end
    cfg_l2_threshold = 16'd24;

    // Reset with the path held
    repeat (8) @(negedge clk);
    rst_n <= 1'b1;
    running = 1'b1;
    run_ticks(2);

    // A write while running is refused
    hold_s = 1'b0;
    run_ticks(1);
    wt_access(1, 0, 1, 5, 56'h1234, err, rdata, status);
    if (!err) fail("write accepted while the path runs");
    hold_s = 1'b1;
    run_ticks(1);

    // Out-of-range rows and output neurons are refused
    wt_access(1, 1, 0, N_CORES, 56'h1, err, rdata, status);
    if (!err) fail("layer-2 row outside the layer accepted");

    // Load both layers while held
    $display("neural: loading weights at cycle %0d", cyc);
    for (int j = 0; j < ROWS; j++) begin
      for (int c = 0; c < N_CORES; c++) begin
        data = random_row(N_SPK);
        wt_access(1, 0, c, j, data, err, rdata, status);
        if (err) fail("layer-1 write refused while held");
        l1_row[c][j] = data;
      end
    end
    for (int c = 0; c < N_CORES; c++) begin
      for (int n = 0; n < N_OUT; n++) begin
        data = random_row(256);
        wt_access(1, 1, n, c, data, err, rdata, status);
        if (err) fail("layer-2 write refused while held");
        l2_row[n][c] = data;
      end
    end

    // Read some rows back
    for (int t = 0; t < 8; t++) begin
      int c;
      int j;
      c = int'(rnd() % N_CORES);
      j = int'(rnd() % ROWS);
      wt_access(0, 0, c, j, '0, err, rdata, status);
      if (err || rdata !== l1_row[c][j] || status !== 2'b00) fail("layer-1 read-back differs");
      wt_access(0, 1, c, j % N_CORES, '0, err, rdata, status);
      if (err || rdata !== l2_row[c][j%N_CORES] || status !== 2'b00)
        fail("layer-2 read-back differs");
    end
    $display("neural: weights loaded at cycle %0d, %0d errors", cyc, errors);

    // Normal running
    hold_s  = 1'b0;
    density = 30;
    run_ticks(60);
    $display("neural: normal run done at cycle %0d, %0d outputs checked, %0d output spikes", cyc,
             nn_checked, nn_spike_count);

    // Storm at the queue limit
    $display("neural: storm at cycle %0d", cyc);
    storm_inputs = 120;
    density = 100;
    run_ticks(30);
    storm_inputs = 0;
    density = 30;
    run_ticks(10);
    if (overflow_ticks < 20)
      fail($sformatf("only %0d overflow ticks in the storm", overflow_ticks));

    // One copy of a drop count stage upset at a time in a second storm: every drop counted as
    // the reference, and one encoder mismatch pulse per upset
    $display("neural: drop count upsets in a storm at cycle %0d", cyc);
    begin
      int mismatch_before;
      int drop_upsets;
      longint drops_before;
      int unsigned r;
      mismatch_before = mismatch_pulses[U_ENC];
      drops_before = ref_drops;
      drop_upsets = 0;
      storm_inputs = 120;
      density = 100;
      for (int t = 0; t < 120; t++) begin
        repeat (2 + int'(rnd() % 7)) next_cycle();
        r = rnd();
        case (t % 3)
          0: `TB_FLIP(u_spike_enc.u_drop, r)
          1: `TB_FLIP(u_spike_enc.u_drop_groups, r)
          default: `TB_FLIP(u_spike_enc.u_drop_count, r)
        endcase
        drop_upsets++;
      end
      storm_inputs = 0;
      density = 30;
      run_ticks(10);
      if (mismatch_pulses[U_ENC] - mismatch_before != drop_upsets)
        fail($sformatf("%0d encoder mismatch pulses for %0d drop count upsets",
                       mismatch_pulses[U_ENC] - mismatch_before, drop_upsets));
      if (ref_drops - drops_before < 1000)
        fail($sformatf("only %0d drops in the storm with upsets", ref_drops - drops_before));
      if (dut_drops != ref_drops_counted())
        fail($sformatf("drops counted %0d under upsets, expected %0d", dut_drops,
                       ref_drops_counted()));
      $display("neural: %0d drop count upsets over %0d drops", drop_upsets,
               ref_drops - drops_before);
    end

    // Hold for a few ticks, then a flush
    $display("neural: hold and flush at cycle %0d", cyc);
    while ((cyc % 16) != 9) next_cycle();
    hold_s = 1'b1;
    run_ticks(5);
    hold_s = 1'b0;
    run_ticks(8);
    while ((cyc % 16) != 12) next_cycle();
    flush_s = 1'b1;
    next_cycle();
    flush_s = 1'b0;
    run_ticks(8);

    // Local reset of each unit in mid-traffic
    for (int u = 0; u < 3; u++) begin
      $display("neural: local reset of unit %0d at cycle %0d", u, cyc);
      repeat (int'(rnd() % 16)) next_cycle();
      lrst_left[u]   = 16;
      settle_left[u] = 16 + `TK_SETTLE;
      run_ticks(14);
    end

    // Single-bit upset in layer 1: outputs unchanged, row rewritten
    $display("neural: weight upsets at cycle %0d", cyc);
    a = int'(l1_corrected);
    flip_l1(2, 17, 9);
    run_ticks(4);
    if (int'(l1_corrected) - a != 1) fail("layer-1 correction not counted once");

    // Double-bit upset in layer 2, row 6 of output neuron 3
    next_cycle();
    a = cyc;
    while (((a - 36 - 6) % 16) != 0) a++;
    l2_excluded_from[3][6] = (a - 36 - 6) / 16;
    flip_l2(3, 6, 1, 30);
    run_ticks(6);
    if (l2_uncorrectable != 1 || !l2_invalid[3] || fault_pulses != 1) begin
      fail($sformatf(
           "double upset: count %0d invalid %b faults %0d",
           l2_uncorrectable,
           l2_invalid,
           fault_pulses
           ));
    end

    // Rewrite the row while held
    hold_s = 1'b1;
    run_ticks(2);
    data = random_row(256);
    wt_access(1, 1, 3, 6, data, err, rdata, status);
    l2_row[3][6] = data;
    l2_excluded_until[3][6] = (last_ack_cycle - 36 - 6) / 16;
    if ((last_ack_cycle - 36 - 6) % 16 != 0) fail("layer-2 write outside its slot");
    run_ticks(2);
    hold_s = 1'b0;
    run_ticks(8);
    if (l2_invalid != '0) fail("output neuron stays invalid after the rewrite");

    run_ticks(4);

    // One copy of each triplet on the WEIGHT_ECC path upset: no fault, no mark, outputs unchanged
    $display("neural: upsets on the fault path at cycle %0d", cyc);
    a = fault_pulses;
    for (int k = 0; k < 16; k++) begin
      repeat (int'(rnd() % 16)) next_cycle();
      case (k % 6)
        0: u_neuron_l1.g_core[3].u_core.g_bank[1].u_bank.u_double.copy0_reg = 1'b1;
        1: u_neuron_l1.g_core[9].u_core.g_bank[2].u_bank.u_mark.copy1_reg[k] = 1'b1;
        2: u_neuron_l2.g_out[7].u_out.u_bank.u_new_mark.copy2_reg = 1'b1;
        3: u_neuron_l2.g_out[12].u_out.u_bank.u_double.copy1_reg = 1'b1;
        4: u_neuron_l1.u_fault.copy1_reg = 1'b1;
        default: u_neuron_l2.u_fault.copy0_reg = 1'b1;
      endcase
      run_ticks(1);
    end
    run_ticks(2);
    if (fault_pulses != a || l1_invalid != '0 || l2_invalid != '0 || l1_uncorrectable != 0 ||
        l2_uncorrectable != 1)
      fail($sformatf("fault path upsets: %0d faults, invalid %h/%h", fault_pulses - a, l1_invalid,
                     l2_invalid));
    if (dut_drops != ref_drops_counted())
      fail($sformatf("drops counted %0d, expected %0d", dut_drops, ref_drops_counted()));
    if (held_ticks_seen == 0 || nn_spike_count == 0) fail("no held tick or no output spike seen");
    $display(
        "neural: %0d layer-1 and %0d layer-2 ticks checked, %0d drops, %0d overflow ticks, %0d errors",
        l1_checked, nn_checked, ref_drops, overflow_ticks, errors);

    // A flush at each tick phase: the ticks in flight are held, and the membranes start afresh
    $display("neural: flush at each tick phase at cycle %0d", cyc);
    a = 0;
    for (int q = 0; q < 16; q++) begin
      int f;
      int m;
      int held_outputs;
      int held_expected;
      run_ticks(2);
      while ((cyc % 16) != (q + 15) % 16) next_cycle();
      for (int b = 0; b < N_L1; b++) if (dut_v1[b] != '0) a++;
      flush_s = 1'b1;
      next_cycle();
      flush_s = 1'b0;
      f = cyc;
      m = f / 16;
      if (f % 16 != q) fail($sformatf("flush landed at phase %0d, not %0d", f % 16, q));

      // Count held outputs handed over from f + 3 to f + 44, and look at the membranes between
      // the last held update and the first new one of each layer
      held_outputs = 0;
      held_expected = (q <= 9) ? 3 : 2;
      while (cyc < f + 44 || cyc < 16 * m + 50) begin
        next_cycle();
        if (nn_valid && cyc >= f + 3 && cyc <= f + 44) begin
          if (nn_flags[`TK_NNF_HELD]) held_outputs++;
          if (nn_spikes != '0) fail("held output with spikes");
        end
        if (cyc == 16 * m + 30) begin
          for (int b = 0; b < N_L1; b++) begin
            if (dut_v1[b] != '0 || dut_rc1[b] != '0)
              fail($sformatf("flush at phase %0d: layer-1 neuron %0d not cleared", q, b));
          end
        end
        if (cyc == 16 * m + 50) begin
          for (int b = 0; b < N_OUT; b++) begin
            if (dut_v2[b] != '0 || dut_rc2[b] != '0)
              fail($sformatf("flush at phase %0d: layer-2 neuron %0d not cleared", q, b));
          end
        end
      end
      if (held_outputs != held_expected)
        fail($sformatf(
             "flush at phase %0d: %0d held outputs, %0d expected", q, held_outputs, held_expected));
      run_ticks(3);
    end
    if (a == 0) fail("every layer-1 membrane was zero before the flushes");

    // One copy of a sequencer, tick flag, neuron state, threshold or invalid flag triplet upset at
    // a time while the path runs: every output and membrane as the reference, every beat kept, and
    // one mismatch pulse per upset
    $display("neural: sequencer, tick flag and neuron state upsets at cycle %0d", cyc);
    begin
      int beats_before[3];
      int mismatch_before[3];
      int upsets[3];
      int start;
      int unit;
      upsets = '{0, 0, 0};
      while ((cyc % 16) != 0) next_cycle();
      start = cyc;
      beats_before = beats;
      mismatch_before = mismatch_pulses;
      for (int t = 0; t < 4 * N_CONTROL; t++) begin
        repeat (4 + int'(rnd() % 13)) next_cycle();
        upset_control(t % N_CONTROL, rnd(), unit);
        upsets[unit]++;
      end
      run_ticks(2);
      while ((cyc % 16) != 0) next_cycle();
      for (int u = 0; u < 3; u++) begin
        if (beats[u] - beats_before[u] != (cyc - start) / 16)
          fail($sformatf("unit %0d beat %0d times in %0d ticks under upsets", u,
                         beats[u] - beats_before[u], (cyc - start) / 16));
        if (mismatch_pulses[u] - mismatch_before[u] != upsets[u])
          fail($sformatf("unit %0d: %0d mismatch pulses for %0d upsets", u,
                         mismatch_pulses[u] - mismatch_before[u], upsets[u]));
      end
    end

    // Upsets into the host port, the memory port and the write-back registers during host writes
    // and scrubbing, then a full read-back: every row exact, no fault, no mark
    $display("neural: port and write-back upsets at cycle %0d", cyc);
    begin
      int mismatch_before[3];
      int upsets[3];
      int faults_before;
      int bad_rows;
      int l1_touched[ROWS];
      int l2_touched[N_CORES];
      upsets = '{0, 0, 0};
      for (int j = 0; j < ROWS; j++) l1_touched[j] = -100000;
      for (int j = 0; j < N_CORES; j++) l2_touched[j] = -100000;
      mismatch_before = mismatch_pulses;
      faults_before = fault_pulses;
      hold_s = 1'b1;
      run_ticks(2);
      for (int t = 0; t < 6 * N_PORT; t++) begin
        int target;
        int layer;
        int row;
        int delay;
        int unit;
        int unsigned r;
        target = t % N_PORT;
        layer = (target < 7) ? 0 : 1;
        row = layer == 0 ? int'(rnd() % ROWS) : int'(rnd() % N_CORES);
        data = random_row(layer == 0 ? N_SPK : 256);
        delay = int'(rnd() % 24);
        r = rnd();

        // Give another row of the same memory a single-bit error to keep the write-back busy.
        // Only a row untouched for 20 ticks is taken, so that no row collects two errors.
        for (int tries = 0; tries < 8; tries++) begin
          int victim;
          victim = layer == 0 ? int'(rnd() % ROWS) : int'(rnd() % N_CORES);
          if (victim != row && layer == 0 && cyc - l1_touched[victim] > 320) begin
            flip_l1(2, victim, int'(rnd() % 63));
            l1_touched[victim] = cyc;
            break;
          end
          if (victim != row && layer == 1 && cyc - l2_touched[victim] > 320) begin
            flip_l2(3, victim, int'(rnd() % 63), -1);
            l2_touched[victim] = cyc;
            break;
          end
        end
        fork
          wt_access(1, layer, layer == 0 ? 2 : 3, row, data, err, rdata, status);
          begin
            repeat (delay) next_cycle();
            upset_port(target, r, unit);
            if (unit >= 0) upsets[unit]++;
          end
        join

        // Keep the next upset apart, so that each gives its own mismatch pulse
        repeat (3) next_cycle();
        if (err) fail("write refused under port upsets");
        if (layer == 0) begin
          l1_row[2][row] = data;
          l1_touched[row] = cyc;
        end else begin
          l2_row[3][row] = data;
          l2_touched[row] = cyc;
        end
      end
      run_ticks(3);

      // Read every row back
      bad_rows = 0;
      for (int c = 0; c < N_CORES; c++) begin
        for (int j = 0; j < ROWS; j++) begin
          wt_access(0, 0, c, j, '0, err, rdata, status);
          if (err || rdata !== l1_row[c][j] || status[1]) bad_rows++;
        end
      end
      for (int n = 0; n < N_OUT; n++) begin
        for (int c = 0; c < N_CORES; c++) begin
          wt_access(0, 1, n, c, '0, err, rdata, status);
          if (err || rdata !== l2_row[n][c] || status[1]) bad_rows++;
        end
      end
      if (bad_rows != 0) fail($sformatf("%0d rows differ after port upsets", bad_rows));
      if (fault_pulses != faults_before || l1_invalid != '0 || l2_invalid != '0)
        fail($sformatf("port upsets: %0d faults, invalid %h/%h", fault_pulses - faults_before,
                       l1_invalid, l2_invalid));
      for (int u = U_L1; u <= U_L2; u++) begin
        if (mismatch_pulses[u] - mismatch_before[u] != upsets[u])
          fail($sformatf("unit %0d: %0d mismatch pulses for %0d port upsets", u,
                         mismatch_pulses[u] - mismatch_before[u], upsets[u]));
      end
      hold_s = 1'b0;
      run_ticks(4);
      $display("neural: %0d membrane checks, %0d errors", membrane_checks, errors);
    end

    // Upsets into the read data and status of both host ports after a read: the read value
    // stays until the next read, and every upset gives one mismatch pulse
    $display("neural: read data and status upsets at cycle %0d", cyc);
    begin
      int mismatch_before[3];
      int upsets[3];
      int bad_reads;
      upsets = '{0, 0, 0};
      bad_reads = 0;
      mismatch_before = mismatch_pulses;
      for (int t = 0; t < 32; t++) begin
        int layer;
        int index;
        int row;
        int unsigned r;
        logic [DW-1:0] expected;
        layer = t % 2;
        index = layer == 0 ? int'(rnd() % N_CORES) : int'(rnd() % N_OUT);
        row = layer == 0 ? int'(rnd() % ROWS) : int'(rnd() % N_CORES);
        expected = layer == 0 ? l1_row[index][row] : l2_row[index][row];
        wt_access(0, layer, index, row, '0, err, rdata, status);
        if (err || rdata !== expected || status[1]) bad_reads++;

        // Flip one copy of the data or the status, then poll the outputs
        r = rnd();
        repeat (int'(rnd() % 4)) next_cycle();
        case (t % 4)
          0: `TB_FLIP(u_neuron_l1.u_port.u_rdata, r)
          1: `TB_FLIP(u_neuron_l2.u_port.u_rdata, r)
          2: `TB_FLIP(u_neuron_l1.u_port.u_wstatus, r)
          default: `TB_FLIP(u_neuron_l2.u_port.u_wstatus, r)
        endcase
        upsets[layer == 0 ? U_L1 : U_L2]++;
        repeat (4) begin
          next_cycle();
          if ((layer == 0 ? l1_rdata : l2_rdata) !== rdata ||
              (layer == 0 ? l1_status : l2_status) !== status)
            bad_reads++;
        end
      end
      if (bad_reads != 0) fail($sformatf("%0d reads changed under read data upsets", bad_reads));
      for (int u = U_L1; u <= U_L2; u++) begin
        if (mismatch_pulses[u] - mismatch_before[u] != upsets[u])
          fail($sformatf("unit %0d: %0d mismatch pulses for %0d read data upsets", u,
                         mismatch_pulses[u] - mismatch_before[u], upsets[u]));
      end
    end

    // A single-bit weight error, then one weight bit of the decoded row register flipped in the
    // cycle the corrected row is taken for write-back. The flip is made only while the row is
    // gated off, so that it cannot change the sums. The row must read back exact and clean, the
    // outputs follow the reference, each error is counted once and no fault is raised.
    $display("neural: decoded row upsets at write-back at cycle %0d", cyc);
    begin
      int faults_before;
      int corrected_before;
      int errors_made;
      int flips_made;
      faults_before = fault_pulses;
      corrected_before = int'(l1_corrected);
      errors_made = 0;
      flips_made = 0;
      for (int t = 0; t < 64 && flips_made < 12; t++) begin
        int row;
        int waited;
        row = int'(rnd() % ROWS);
        flip_l1(2, row, int'(rnd() % 63));
        errors_made++;
        waited = 0;
        while (!l1_scrub_load(row & 3) && waited < 48) begin
          next_cycle();
          waited++;
        end
        if (waited >= 48) fail($sformatf("row %0d: no write-back after a single-bit error", row));
        if (!l1_active(row & 3)) begin
          flip_l1_decoded(row & 3, `TK_SRC_W + int'(rnd() % (DW - `TK_SRC_W)));
          flips_made++;
        end
        run_ticks(2);
        wt_access(0, 0, 2, row, '0, err, rdata, status);
        if (err || rdata !== l1_row[2][row] || status !== 2'b00)
          fail($sformatf("row %0d after write-back: err %b status %b data %h, expected %h", row,
                         err, status, rdata, l1_row[2][row]));
      end
      if (flips_made < 12) fail($sformatf("only %0d write-back cycles with the row gated off",
                                          flips_made));
      if (int'(l1_corrected) - corrected_before != errors_made)
        fail($sformatf("%0d corrections counted for %0d errors", int'(l1_corrected) -
                       corrected_before, errors_made));
      if (fault_pulses != faults_before || l1_invalid != '0)
        fail($sformatf("write-back upsets: %0d faults, invalid %h", fault_pulses - faults_before,
                       l1_invalid));
    end

    // One weight bit of the decoded row register flipped in the cycle a host read takes the row,
    // half of the rows with a single-bit error: NN_RDATA exact and NN_WSTATUS as the stored word
    $display("neural: decoded row upsets during host reads at cycle %0d", cyc);
    begin
      int flips_made;
      int bad_reads;
      flips_made = 0;
      bad_reads = 0;
      for (int t = 0; t < 64 && flips_made < 12; t++) begin
        int row;
        bit corrupt;
        row = int'(rnd() % ROWS);
        corrupt = t % 2 == 1;

        // Start just after the row's compute slot, so the capture is its first read after the flip
        while (u_neuron_l1.schedule_reg != 4'(((row >> 2) + 4) % 16)) next_cycle();
        if (corrupt) flip_l1(2, row, int'(rnd() % 63));
        fork
          wt_access(0, 0, 2, row, '0, err, rdata, status);
          begin
            int waited;
            waited = 0;
            while (!u_neuron_l1.u_port.capture && waited < 100) begin
              next_cycle();
              waited++;
            end
            if (u_neuron_l1.u_port.capture && !l1_active(row & 3)) begin
              flip_l1_decoded(row & 3, `TK_SRC_W + int'(rnd() % (DW - `TK_SRC_W)));
              flips_made++;
            end
          end
        join
        if (err || rdata !== l1_row[2][row] || status !== {1'b0, corrupt}) bad_reads++;
        run_ticks(2);
      end
      if (flips_made < 12) fail($sformatf("only %0d host reads with the row gated off",
                                          flips_made));
      if (bad_reads != 0) fail($sformatf("%0d host reads wrong under decoded row upsets",
                                         bad_reads));
    end

    // Each tick sequencer in turn pushed out of step: its beat stops and its ticks read held
    // until its local reset. The reference model is left behind from here on.
    checks_off = 1'b1;
    for (int u = 0; u < 3; u++) begin
      int beats_before[3];
      logic [3:0] stuck_phase;
      $display("neural: tick sequencer of unit %0d out of step at cycle %0d", u, cyc);
      next_cycle();
      $assertoff;
      case (u)
        U_ENC: begin
          stuck_phase = u_spike_enc.phase ^ 4'h8;
          u_spike_enc.u_phase.copy0_reg = stuck_phase;
          u_spike_enc.u_phase.copy1_reg = stuck_phase;
          u_spike_enc.u_phase.copy2_reg = stuck_phase;
        end
        U_L1: begin
          stuck_phase = u_neuron_l1.phase ^ 4'h8;
          u_neuron_l1.u_phase.copy0_reg = stuck_phase;
          u_neuron_l1.u_phase.copy1_reg = stuck_phase;
          u_neuron_l1.u_phase.copy2_reg = stuck_phase;
        end
        default: begin
          stuck_phase = u_neuron_l2.phase ^ 4'h8;
          u_neuron_l2.u_phase.copy0_reg = stuck_phase;
          u_neuron_l2.u_phase.copy1_reg = stuck_phase;
          u_neuron_l2.u_phase.copy2_reg = stuck_phase;
        end
      endcase
      run_ticks(2);
      $asserton;
      unheld_seen = '0;
      beats_before = beats;
      run_ticks(12);
      for (int v = 0; v < 3; v++) begin
        if (v == u && beats[v] != beats_before[v])
          fail($sformatf("unit %0d beat %0d times out of step", u, beats[v] - beats_before[v]));
        if (v != u && beats[v] - beats_before[v] != 12)
          fail($sformatf("unit %0d beat %0d times in 12 ticks", v, beats[v] - beats_before[v]));
      end
      if (unheld_seen[u]) fail($sformatf("unit %0d handed over an unheld tick out of step", u));
      lrst_left[u]   = 16;
      settle_left[u] = 16 + `TK_SETTLE;
      run_ticks(10);
      beats_before = beats;
      run_ticks(4);
      if (beats[u] - beats_before[u] != 4)
        fail($sformatf("unit %0d beat %0d times in 4 ticks after its local reset", u,
                       beats[u] - beats_before[u]));
    end
    if (errors == 0) begin
      $display("PASS neural");
      $finish;
    end else begin
      $display("FAIL neural: %0d errors", errors);
      $finish(1);
    end
  end

endmodule
