// Layer-1 core testbench

`include "tk_defs.vh"

`ifndef TB_RAM_MEM
`define TB_RAM_MEM u_ram.g_macro.g_slice[0].g_64.u_macro.mem
`endif

module tb_neuron_core;

  localparam N_SPK = 256;
  localparam N_NPC = `TK_N_NPC;
  localparam ROWS = `TK_AXONS;
  localparam DW = `TK_ROW_DATA_W;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam WW = `TK_WEIGHT_W;
  localparam MAX_CYCLES = 40000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg init = 1'b0;
  reg [3:0] phase = 4'd0;
  reg clear = 1'b0;
  reg held = 1'b1;
  reg [N_SPK-1:0] spk = '0;
  reg [15:0] cfg_threshold = 16'd64;
  reg [15:0] cfg_reset = 16'd0;
  reg [3:0] cfg_leak = 4'd3;
  reg [3:0] cfg_refractory = 4'd2;
  reg host_go = 1'b0;
  reg [1:0] host_bank = 2'd0;
  reg [DW-1:0] enc_data = '0;
  wire [CODE_W-1:0] enc_code;
  wire [CODE_W-1:0] rd_code;
  wire rd_single;
  wire rd_double;
  wire [N_NPC-1:0] spikes;
  wire invalid;
  wire uncorr;
  wire [2:0] corrected;
  wire [2:0] new_mark;
  wire mismatch;

  always #5 clk = ~clk;

  tk_secded_enc #(
      .DATA_W(DW)
  ) u_tb_enc (
      .data_i(enc_data),
      .code_o(enc_code)
  );

  tk_neuron_core #(
      .N_SPK(N_SPK),
      .N_NPC(N_NPC)
  ) dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .local_rst_i     (1'b0),
      .init_i          (init),
      .phase_next_i    (phase + 4'd1),
      .clear_i         (clear),
      .held_i          (held),
      .spk_i           (spk),
      .cfg_threshold_i (cfg_threshold),
      .cfg_reset_i     (cfg_reset),
      .cfg_leak_i      (cfg_leak),
      .cfg_refractory_i(cfg_refractory),
      .host_go_i       (host_go),
      .host_bank_i     (host_bank),
      .host_code_i     (enc_code),
      .rd_code_o       (rd_code),
      .rd_single_o     (rd_single),
      .rd_double_o     (rd_double),
      .spikes_o        (spikes),
      .invalid_o       (invalid),
      .uncorr_o        (uncorr),
      .corrected_o     (corrected),
      .new_mark_o      (new_mark),
      .mismatch_o      (mismatch)
  );

  // Count mismatch cycles apart from the cycles of the state upsets
  int mismatch_cycles = 0;
  int upset_hits = 0;
  bit upset_cycle[int];

  always @(posedge clk) begin
    if (rst_n && mismatch) begin
      if (upset_cycle.exists(cyc)) upset_hits++;
      else mismatch_cycles++;
    end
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

  // Reference state
  logic [DW-1:0] ref_row[ROWS];
  int row_excluded[ROWS];
  int ref_v[N_NPC];
  int ref_rc[N_NPC];
  bit ref_spike[N_NPC];
  logic [N_SPK-1:0] ref_spk[int];
  bit ref_held[int];
  bit ref_clear_before[int];
  bit ref_clear_at[int];
  int errors = 0;
  int checks = 0;
  int seen_high = 0;
  int seen_low = 0;
  int seen_refractory = 0;
  int seen_spike = 0;
  int ref_first_tick = 1 << 30;

  // Threshold seen by one flipped copy, by tick, and the decisions it would change
  int flipped_threshold[int];
  int threshold_changes[int];

  // Pending row changes by first tick
  typedef struct {
    int tick;
    int row;
    logic [DW-1:0] data;
    bit exclude;
    bit restore;
  } row_event_t;
  row_event_t row_events[$];

  // Stored code words after each host write
  logic [63:0] golden[ROWS];

  function automatic int weight_of(logic [DW-1:0] row, int i);
    logic signed [WW-1:0] w;
    w = row[`TK_SRC_W+WW*i+:WW];
    return int'(w);
  endfunction

  function automatic void apply_row_events(int k);
    int n;
    n = 0;
    while (n < row_events.size()) begin
      if (row_events[n].tick <= k) begin
        if (row_events[n].exclude) begin
          row_excluded[row_events[n].row] = 1;
        end
        if (row_events[n].restore) begin
          ref_row[row_events[n].row] = row_events[n].data;
          row_excluded[row_events[n].row] = 0;
        end
        row_events.delete(n);
      end else begin
        n++;
      end
    end
  endfunction

  // Reference tick from the specification
  function automatic void ref_tick(int k);
    int in_sum;
    int t;
    int vp;
    int thr;
    int rst_v;
    int src;
    apply_row_events(k);
    thr   = int'($signed(cfg_threshold));
    rst_v = int'($signed(cfg_reset));
    for (int i = 0; i < N_NPC; i++) begin
      in_sum = 0;
      for (int j = 0; j < ROWS; j++) begin
        src = int'(ref_row[j][`TK_SRC_W-1:0]);
        if (!row_excluded[j] && src < N_SPK && ref_spk.exists(k) && ref_spk[k][src]) begin
          in_sum += weight_of(ref_row[j], i);
        end
      end
      if (ref_clear_before.exists(k)) begin
        ref_v[i]  = 0;
        ref_rc[i] = 0;
      end
      t  = ref_v[i] - (ref_v[i] >>> cfg_leak) + in_sum;
      vp = (t > 32767) ? 32767 : ((t < -32768) ? -32768 : t);
      if (t > 32767) seen_high++;
      if (t < -32768) seen_low++;
      if (flipped_threshold.exists(k) && !(ref_held.exists(k) && ref_held[k]) &&
          !ref_clear_at.exists(k) && ref_rc[i] == 0 && ((vp >= thr) != (vp >= flipped_threshold[k]))) begin
        threshold_changes[k]++;
      end
      if ((ref_held.exists(k) && ref_held[k]) || ref_clear_at.exists(k)) begin
        ref_v[i] = 0;
        ref_rc[i] = 0;
        ref_spike[i] = 0;
      end else if (ref_rc[i] > 0) begin
        ref_rc[i]--;
        ref_v[i] = rst_v;
        ref_spike[i] = 0;
        seen_refractory++;
      end else if (vp >= thr) begin
        ref_spike[i] = 1;
        ref_v[i] = rst_v;
        ref_rc[i] = int'(cfg_refractory);
        seen_spike++;
      end else begin
        ref_v[i] = vp;
        ref_spike[i] = 0;
      end
    end
  endfunction

  // Macro word access by bank
  function automatic logic [63:0] mem_read(int bank, int addr);
    case (bank)
      0: return dut.g_bank[0].u_bank.`TB_RAM_MEM[addr];
      1: return dut.g_bank[1].u_bank.`TB_RAM_MEM[addr];
      2: return dut.g_bank[2].u_bank.`TB_RAM_MEM[addr];
      default: return dut.g_bank[3].u_bank.`TB_RAM_MEM[addr];
    endcase
  endfunction

  task automatic mem_write(int bank, int addr, logic [63:0] word);
    case (bank)
      0: dut.g_bank[0].u_bank.`TB_RAM_MEM[addr] = word;
      1: dut.g_bank[1].u_bank.`TB_RAM_MEM[addr] = word;
      2: dut.g_bank[2].u_bank.`TB_RAM_MEM[addr] = word;
      default: dut.g_bank[3].u_bank.`TB_RAM_MEM[addr] = word;
    endcase
  endtask

  function automatic int membrane_of(int i);
    logic [15:0] v;
    case (i)
      0: v = dut.g_neuron[0].u_update.membrane_reg;
      1: v = dut.g_neuron[1].u_update.membrane_reg;
      2: v = dut.g_neuron[2].u_update.membrane_reg;
      3: v = dut.g_neuron[3].u_update.membrane_reg;
      4: v = dut.g_neuron[4].u_update.membrane_reg;
      5: v = dut.g_neuron[5].u_update.membrane_reg;
      6: v = dut.g_neuron[6].u_update.membrane_reg;
      default: v = dut.g_neuron[7].u_update.membrane_reg;
    endcase
    return int'($signed(v));
  endfunction

  function automatic int refractory_of(int i);
    case (i)
      0: return int'(dut.g_neuron[0].u_update.refr_reg);
      1: return int'(dut.g_neuron[1].u_update.refr_reg);
      2: return int'(dut.g_neuron[2].u_update.refr_reg);
      3: return int'(dut.g_neuron[3].u_update.refr_reg);
      4: return int'(dut.g_neuron[4].u_update.refr_reg);
      5: return int'(dut.g_neuron[5].u_update.refr_reg);
      6: return int'(dut.g_neuron[6].u_update.refr_reg);
      default: return int'(dut.g_neuron[7].u_update.refr_reg);
    endcase
  endfunction

  // Cycle count, cycle 0 after reset
  int cyc = -8;

  always @(posedge clk) begin
    cyc <= cyc + 1;
    if (cyc > MAX_CYCLES) begin
      $display("FAIL neuron_core: watchdog at cycle %0d", cyc);
      $finish(1);
    end
  end

  // Check the spikes, membranes and refractory counts of tick k at 16k + 38
  int value_errors = 0;

  always @(negedge clk) begin
    int k;
    if (cyc >= 38 && (cyc % 16) == 6) begin
      k = (cyc - 38) / 16;
      ref_tick(k);
      if (k >= ref_first_tick) begin
        for (int i = 0; i < N_NPC; i++) begin
          int membrane;
          int refractory;
          membrane   = membrane_of(i);
          refractory = refractory_of(i);
          checks++;
          if (spikes[i] !== ref_spike[i] || membrane != ref_v[i] || refractory != ref_rc[i]) begin
            errors++;
            value_errors++;
            if (errors < 10) begin
              $display("ERROR tick %0d neuron %0d: spike %b/%b membrane %0d/%0d refractory %0d/%0d",
                       k, i, spikes[i], ref_spike[i], membrane, ref_v[i], refractory, ref_rc[i]);
            end
          end
        end
      end
    end
  end

  // Count error events
  int corrected_total = 0;
  int new_mark_total = 0;
  int uncorr_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) begin
      corrected_total <= corrected_total + int'(corrected);
      new_mark_total  <= new_mark_total + int'(new_mark);
      if (uncorr) uncorr_cycles <= uncorr_cycles + 1;
    end
  end

  // Drive phase and spikes for the cycle that follows
  task automatic next_cycle();
    @(negedge clk);
    phase <= 4'((cyc) % 16);
    if ((cyc % 16) == 3 && cyc >= 19) begin
      spk <= ref_spk.exists((cyc - 19) / 16) ? ref_spk[(cyc-19)/16] : '0;
    end
    held <= (cyc % 16 == 5) ? (ref_held.exists((cyc - 37) / 16) && ref_held[(cyc-37)/16]) : 1'b0;
  endtask

  task automatic wait_phase(int p);
    do begin
      next_cycle();
    end while (cyc % 16 != p);
  endtask

  // Host write of row j during running; returns its first tick
  task automatic host_write(int j, logic [DW-1:0] data);
    int s;
    int w;
    s = j >> 2;
    wait_phase((s + 15) % 16);
    host_go   <= 1'b1;
    host_bank <= 2'(j & 3);
    enc_data  <= data;
    w = cyc + 1;
    next_cycle();
    host_go <= 1'b0;
    row_events.push_back('{tick: w / 16 - 1, row: j, data: data, exclude : 0, restore: 1});
    repeat (2) next_cycle();
    golden[j] = mem_read(j & 3, j >> 2);
  endtask

  function automatic logic [DW-1:0] random_row(int src_range, int wmode);
    logic [DW-1:0] r;
    r = '0;
    r[`TK_SRC_W-1:0] = 8'(rnd() % src_range);
    for (int i = 0; i < 8; i++) begin
      case (wmode)
        1: r[`TK_SRC_W+WW*i+:WW] = 6'sd31;
        2: r[`TK_SRC_W+WW*i+:WW] = -6'sd32;
        default: r[`TK_SRC_W+WW*i+:WW] = 6'(rnd());
      endcase
    end
    return r;
  endfunction

  task automatic load_all(int wmode);
    for (int j = 0; j < ROWS; j++) begin
      host_write(j, random_row(N_SPK, wmode));
    end
  endtask

  // Spikes of ticks k0 to k1 at a given density in percent
  task automatic plan_spikes(int k0, int k1, int density);
    logic [N_SPK-1:0] v;
    for (int k = k0; k <= k1; k++) begin
      for (int b = 0; b < N_SPK; b++) v[b] = (rnd() % 100) < density;
      ref_spk[k] = v;
    end
  endtask

  function automatic int current_tick();
    return cyc / 16;
  endfunction

  // Change configuration at phase 10, away from the update
  task automatic set_cfg(int thr, int rst_v, int leak, int refr);
    wait_phase(10);
    cfg_threshold <= 16'(thr);
    cfg_reset <= 16'(rst_v);
    cfg_leak <= 4'(leak);
    cfg_refractory <= 4'(refr);
  endtask

  task automatic run_ticks(int n);
    repeat (16 * n) next_cycle();
  endtask

  // Flip bits in a stored row
  task automatic flip_row(int j, int b0, int b1);
    logic [63:0] word;
    word = mem_read(j & 3, j >> 2);
    word[b0] = ~word[b0];
    if (b1 >= 0) word[b1] = ~word[b1];
    mem_write(j & 3, j >> 2, word);
  endtask

  // Flip one bit of one copy of a neuron's membrane or refractory triplet
`define TB_FLIP_STATE(n, field, copy, b) \
    case (copy) \
      0: dut.g_neuron[n].u_update.field.copy0_reg[b] = ~dut.g_neuron[n].u_update.field.copy0_reg[b]; \
      1: dut.g_neuron[n].u_update.field.copy1_reg[b] = ~dut.g_neuron[n].u_update.field.copy1_reg[b]; \
      default: \
        dut.g_neuron[n].u_update.field.copy2_reg[b] = ~dut.g_neuron[n].u_update.field.copy2_reg[b]; \
    endcase

  task automatic flip_state(int n, bit refractory, int copy, int b);
    if (refractory) begin
      case (n)
        0: `TB_FLIP_STATE(0, u_refractory, copy, b % `TK_REFR_W)
        1: `TB_FLIP_STATE(1, u_refractory, copy, b % `TK_REFR_W)
        2: `TB_FLIP_STATE(2, u_refractory, copy, b % `TK_REFR_W)
        3: `TB_FLIP_STATE(3, u_refractory, copy, b % `TK_REFR_W)
        4: `TB_FLIP_STATE(4, u_refractory, copy, b % `TK_REFR_W)
        5: `TB_FLIP_STATE(5, u_refractory, copy, b % `TK_REFR_W)
        6: `TB_FLIP_STATE(6, u_refractory, copy, b % `TK_REFR_W)
        default: `TB_FLIP_STATE(7, u_refractory, copy, b % `TK_REFR_W)
      endcase
    end else begin
      case (n)
        0: `TB_FLIP_STATE(0, u_membrane, copy, b % `TK_MEMBRANE_W)
        1: `TB_FLIP_STATE(1, u_membrane, copy, b % `TK_MEMBRANE_W)
        2: `TB_FLIP_STATE(2, u_membrane, copy, b % `TK_MEMBRANE_W)
        3: `TB_FLIP_STATE(3, u_membrane, copy, b % `TK_MEMBRANE_W)
        4: `TB_FLIP_STATE(4, u_membrane, copy, b % `TK_MEMBRANE_W)
        5: `TB_FLIP_STATE(5, u_membrane, copy, b % `TK_MEMBRANE_W)
        6: `TB_FLIP_STATE(6, u_membrane, copy, b % `TK_MEMBRANE_W)
        default: `TB_FLIP_STATE(7, u_membrane, copy, b % `TK_MEMBRANE_W)
      endcase
    end
  endtask

  // Flip one bit of one copy of a neuron's update datapath triplet
`define TB_FLIP_NEURON(n, field, copy, b) \
    case (n) \
      0: `TB_FLIP_STATE(0, field, copy, b) \
      1: `TB_FLIP_STATE(1, field, copy, b) \
      2: `TB_FLIP_STATE(2, field, copy, b) \
      3: `TB_FLIP_STATE(3, field, copy, b) \
      4: `TB_FLIP_STATE(4, field, copy, b) \
      5: `TB_FLIP_STATE(5, field, copy, b) \
      6: `TB_FLIP_STATE(6, field, copy, b) \
      default: `TB_FLIP_STATE(7, field, copy, b) \
    endcase

  // Flip one bit of one copy of a core triplet
`define TB_FLIP_COPY(scope, copy, b) \
    case (copy) \
      0: scope.copy0_reg[b] = ~scope.copy0_reg[b]; \
      1: scope.copy1_reg[b] = ~scope.copy1_reg[b]; \
      default: scope.copy2_reg[b] = ~scope.copy2_reg[b]; \
    endcase

  task automatic flip_threshold(int copy, int b);
    `TB_FLIP_COPY(dut.u_threshold, copy, b)
  endtask

  localparam int ACC_W = WW + $clog2(`TK_AXONS);
  localparam int PATH_LEAK = 0;
  localparam int PATH_SHIFTED = 1;
  localparam int PATH_LEAKED = 2;
  localparam int PATH_SUM = 3;
  localparam int PATH_ACC = 4;
  localparam int PATH_RESET_VALUE = 5;
  localparam int PATH_REFRACTORY_VALUE = 6;
  localparam int PATHS = 7;

  task automatic flip_acc(int n, int copy, int b);
    case (n)
      0: `TB_FLIP_COPY(dut.g_neuron[0].u_acc, copy, b)
      1: `TB_FLIP_COPY(dut.g_neuron[1].u_acc, copy, b)
      2: `TB_FLIP_COPY(dut.g_neuron[2].u_acc, copy, b)
      3: `TB_FLIP_COPY(dut.g_neuron[3].u_acc, copy, b)
      4: `TB_FLIP_COPY(dut.g_neuron[4].u_acc, copy, b)
      5: `TB_FLIP_COPY(dut.g_neuron[5].u_acc, copy, b)
      6: `TB_FLIP_COPY(dut.g_neuron[6].u_acc, copy, b)
      default: `TB_FLIP_COPY(dut.g_neuron[7].u_acc, copy, b)
    endcase
  endtask

  task automatic flip_path(int n, int path, int copy, int b);
    case (path)
      PATH_LEAK: `TB_FLIP_NEURON(n, u_leak, copy, b % `TK_LEAK_W)
      PATH_SHIFTED: `TB_FLIP_NEURON(n, u_shifted, copy, b % `TK_MEMBRANE_W)
      PATH_LEAKED: `TB_FLIP_NEURON(n, u_leaked, copy, b % `TK_MEMBRANE_W)
      PATH_SUM: `TB_FLIP_NEURON(n, u_sum, copy, b % (`TK_MEMBRANE_W + 2))
      PATH_ACC: flip_acc(n, copy, b % ACC_W);
      PATH_RESET_VALUE: `TB_FLIP_COPY(dut.u_reset_value, copy, b % `TK_MEMBRANE_W)
      PATH_REFRACTORY_VALUE: `TB_FLIP_COPY(dut.u_refractory_value, copy, b % `TK_REFR_W)
      default: $fatal(1, "no datapath register %0d", path);
    endcase
  endtask

  // Phase in which each register feeds the update: the leak shift two cycles
  // before calc, the shifted membrane one before, the leak term and the
  // accumulator at calc, and the sum and parameter copies at the update
  function automatic int path_phase(int path);
    case (path)
      PATH_LEAK: return 2;
      PATH_SHIFTED: return 3;
      PATH_LEAKED: return 4;
      PATH_ACC: return 4;
      default: return 5;
    endcase
  endfunction

  initial begin
    int k;
    int j;
    int flips;
    int mark_before;
    int corr_before;
    int path_errors_before;
    int feeding_flips;
    void'($value$plusargs("seed=%d", seed));
    rng_state = 32'h9E37_79B9 ^ seed;
    for (int i = 0; i < N_NPC; i++) begin
      ref_v[i] = 0;
      ref_rc[i] = 0;
      ref_spike[i] = 0;
    end
    for (int r = 0; r < ROWS; r++) begin
      ref_row[r] = '0;
      row_excluded[r] = 0;
    end
    $display("neuron_core: seed %0d", seed);

    // Reset and zero-row sweep
    repeat (8) @(negedge clk);
    rst_n <= 1'b1;
    init  <= 1'b1;
    repeat (20) next_cycle();
    init <= 1'b0;

    // Load weights with the ticks held
    for (int t = -2; t < 12; t++) ref_held[t] = 1;
    $display("neuron_core: loading rows at cycle %0d", cyc);
    load_all(0);
    ref_first_tick = current_tick() + 1;
    for (int t = current_tick() - 1; t < ref_first_tick + 1; t++) ref_held[t] = 1;
    $display("neuron_core: checks from tick %0d", ref_first_tick);

    // Random weights and spikes
    set_cfg(int'(rnd() % 400), int'(rnd() % 64) - 32, 3, 2);
    plan_spikes(current_tick(), current_tick() + 60, 35);
    run_ticks(20);
    set_cfg(int'(rnd() % 200) - 100, 0, 0, 0);
    run_ticks(10);
    set_cfg(1000, -200, 1, 5);
    run_ticks(10);
    $display("neuron_core: random part done at cycle %0d, %0d checks, %0d errors", cyc, checks,
             errors);

    // Held ticks and clears
    k = current_tick();
    ref_held[k+2] = 1;
    ref_held[k+3] = 1;
    plan_spikes(k, k + 40, 50);
    run_ticks(6);
    wait_phase(12);
    clear <= 1'b1;
    ref_clear_before[cyc/16-1] = 1;
    next_cycle();
    clear <= 1'b0;
    run_ticks(6);

    // Saturation at the top
    $display("neuron_core: saturation tests at cycle %0d", cyc);
    load_all(1);
    set_cfg(32767, 0, 15, 1);
    plan_spikes(current_tick(), current_tick() + 60, 100);
    run_ticks(40);

    // Saturation at the bottom
    load_all(2);
    set_cfg(100, 0, 15, 0);
    plan_spikes(current_tick(), current_tick() + 60, 100);
    run_ticks(30);
    if (seen_high == 0 || seen_low == 0) begin
      errors++;
      $display("ERROR saturation not reached: high %0d low %0d", seen_high, seen_low);
    end

    // Single-bit upsets: outputs unchanged, rows rewritten
    $display("neuron_core: single-bit upsets at cycle %0d", cyc);
    load_all(0);
    set_cfg(150, -20, 2, 1);
    plan_spikes(current_tick(), current_tick() + 80, 40);
    run_ticks(2);
    corr_before = corrected_total;
    flips = 0;
    for (int n = 0; n < 24; n++) begin
      j = int'(rnd() % ROWS);
      wait_phase(int'(rnd() % 16));
      flip_row(j, int'(rnd() % CODE_W), -1);
      flips++;
      run_ticks(2);
      if (mem_read(j & 3, j >> 2) !== golden[j]) begin
        errors++;
        $display("ERROR row %0d not rewritten after a single upset", j);
      end
    end
    run_ticks(1);
    if (corrected_total - corr_before != flips) begin
      errors++;
      $display("ERROR corrected count %0d, expected %0d", corrected_total - corr_before, flips);
    end
    if (invalid !== 1'b0) begin
      errors++;
      $display("ERROR core invalid after single upsets");
    end

    // Double-bit upset: row excluded and flagged until rewritten
    $display("neuron_core: double-bit upsets at cycle %0d", cyc);
    mark_before = new_mark_total;
    j = int'(rnd() % ROWS);
    next_cycle();
    begin
      int a;
      a = cyc;
      while ((a % 16) != (j >> 2)) a++;
      row_events.push_back('{tick: a / 16 - 1, row: j, data: '0, exclude : 1, restore: 0});
    end
    flip_row(j, 3, 40);
    run_ticks(3);
    if (invalid !== 1'b1 || new_mark_total - mark_before != 1 || uncorr_cycles == 0) begin
      errors++;
      $display("ERROR double upset: invalid %b marks %0d uncorr cycles %0d", invalid,
               new_mark_total - mark_before, uncorr_cycles);
    end
    // A third flip decodes as correctable, yet the marked row stays out
    corr_before = corrected_total;
    flip_row(j, 50, -1);
    run_ticks(3);
    if (invalid !== 1'b1 || corrected_total != corr_before) begin
      errors++;
      $display("ERROR marked row: invalid %b corrections %0d", invalid,
               corrected_total - corr_before);
    end
    host_write(j, random_row(N_SPK, 0));
    run_ticks(3);
    if (invalid !== 1'b0) begin
      errors++;
      $display("ERROR invalid stays set after the row was rewritten");
    end
    if (new_mark_total - mark_before != 1) begin
      errors++;
      $display("ERROR marked %0d times", new_mark_total - mark_before);
    end
    run_ticks(4);

    // Membrane and refractory upsets during traffic, some in the update cycle: outputs and
    // membranes as the reference, and the mismatch output high in exactly the flip cycles
    $display("neuron_core: membrane and refractory upsets at cycle %0d", cyc);
    set_cfg(120, -10, 2, 3);
    plan_spikes(current_tick(), current_tick() + 140, 40);
    run_ticks(2);
    flips = 0;
    upset_hits = 0;
    for (int n = 0; n < 192; n++) begin
      if (n % 4 == 0) wait_phase(4);
      else repeat (2 + int'(rnd() % 9)) next_cycle();
      flip_state(n % N_NPC, (n / N_NPC) % 2 == 1, (n / (2 * N_NPC)) % 3, int'(rnd() % 16));
      upset_cycle[cyc] = 1'b1;
      flips++;
    end
    run_ticks(3);
    if (upset_hits != flips) begin
      errors++;
      $display("ERROR %0d mismatch cycles at %0d state upsets", upset_hits, flips);
    end

    // Flip datapath copies, mostly in the cycles that feed calc and the update
    $display("neuron_core: update datapath upsets at cycle %0d", cyc);
    flips = 0;
    feeding_flips = 0;
    upset_hits = 0;
    path_errors_before = value_errors;
    for (int n = 0; n < 64 * PATHS; n++) begin
      int path;
      int place;
      if (n == 32 * PATHS) begin
        set_cfg(260, 12, 5, 1);
      end
      if (n % (32 * PATHS) == 0) begin
        plan_spikes(current_tick(), current_tick() + 32 * PATHS + 10, 45);
        run_ticks(2);
      end
      path  = n % PATHS;
      place = int'(rnd() % 4);
      if (place < 2) wait_phase(path_phase(path));
      else if (place == 2) wait_phase(2 + int'(rnd() % 4));
      else wait_phase(int'(rnd() % 16));
      if ((cyc % 16) == path_phase(path)) feeding_flips++;
      flip_path(int'(rnd() % N_NPC), path, int'(rnd() % 3), int'(rnd() % 32));
      upset_cycle[cyc] = 1'b1;
      flips++;
    end
    run_ticks(3);
    $display("neuron_core: %0d datapath upsets, %0d in their feeding phase, %0d value errors",
             flips, feeding_flips, value_errors - path_errors_before);
    if (upset_hits != flips) begin
      errors++;
      $display("ERROR %0d mismatch cycles at %0d datapath upsets", upset_hits, flips);
    end

    // Flip each copy of the threshold triplet in update cycles, with the sign bit against a high
    // threshold (false fires) and against a negative one (lost fires), and with a random bit, then
    // once outside an update
    $display("neuron_core: threshold copy upsets at cycle %0d", cyc);
    flips = 0;
    upset_hits = 0;
    path_errors_before = value_errors;
    begin
      int directed_ticks[$];
      int changed_decisions;
      changed_decisions = 0;
      for (int g = 0; g < 2; g++) begin
        if (g == 0) set_cfg(3000, -10, 2, 3);
        else set_cfg(-2000, -10, 2, 0);
        plan_spikes(current_tick(), current_tick() + 24, 45);
        run_ticks(3);
        for (int copy = 0; copy < 3; copy++) begin
          for (int r = 0; r < 2; r++) begin
            int b;
            b = (r == 1) ? int'(rnd() % 16) : 15;
            wait_phase(5);
            if (dut.update !== 1'b1) begin
              errors++;
              $display("ERROR threshold flip at cycle %0d misses the update", cyc);
            end
            k = (cyc - 37) / 16;
            flipped_threshold[k] = int'($signed(cfg_threshold ^ (16'd1 << b)));
            threshold_changes[k] = 0;
            if (r == 0) directed_ticks.push_back(k);
            flip_threshold(copy, b);
            upset_cycle[cyc] = 1'b1;
            flips++;
            run_ticks(1);
          end
        end
        wait_phase(10);
        if (dut.update !== 1'b0) begin
          errors++;
          $display("ERROR threshold flip at cycle %0d falls in an update", cyc);
        end
        flip_threshold(int'(rnd() % 3), 15);
        upset_cycle[cyc] = 1'b1;
        flips++;
        run_ticks(3);
      end
      foreach (threshold_changes[t]) changed_decisions += threshold_changes[t];
      foreach (directed_ticks[d]) begin
        if (threshold_changes[directed_ticks[d]] == 0) begin
          errors++;
          $display("ERROR threshold flip at tick %0d would change no decision", directed_ticks[d]);
        end
      end
      $display("neuron_core: %0d threshold copy upsets, %0d decisions a single copy would change",
               flips, changed_decisions);
    end
    if (value_errors != path_errors_before) begin
      errors++;
      $display("ERROR %0d spike, membrane or count errors at threshold copy upsets",
               value_errors - path_errors_before);
    end
    if (upset_hits != flips) begin
      errors++;
      $display("ERROR %0d mismatch cycles at %0d threshold copy upsets", upset_hits, flips);
    end

    if (mismatch_cycles != 0) begin
      errors++;
      $display("ERROR triplet mismatch in %0d cycles without an upset", mismatch_cycles);
    end
    if (seen_spike == 0 || seen_refractory == 0) begin
      errors++;
      $display("ERROR no spike or refractory case seen");
    end
    $display("neuron_core: %0d checks, %0d errors, high %0d low %0d spikes %0d refractory %0d",
             checks, errors, seen_high, seen_low, seen_spike, seen_refractory);
    if (errors == 0 && checks > 1000) begin
      $display("PASS neuron_core");
      $finish;
    end else begin
      $display("FAIL neuron_core: %0d errors in %0d checks", errors, checks);
      $finish(1);
    end
  end

endmodule
