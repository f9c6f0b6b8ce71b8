// Output neuron mismatch timing

`include "tk_defs.vh"

module tb_neuron_out_mismatch;

  localparam N_CORES = `TK_N_CORES;
  localparam N_NPC = `TK_N_NPC;
  localparam SW = `TK_TICK_W;
  localparam TICK = `TK_TICK;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam INIT_CYCLES = TICK + 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg init = 1'b0;
  reg [SW-1:0] phase = '0;

  wire [CODE_W-1:0] rd_code;
  wire rd_single;
  wire rd_double;
  wire spike;
  wire invalid;
  wire uncorr;
  wire corrected;
  wire new_mark;
  wire mismatch;

  always #5 clk = ~clk;

  tk_neuron_out #(
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .local_rst_i     (1'b0),
      .init_i          (init),
      .phase_next_i    (phase + 1'b1),
      .clear_i         (1'b0),
      .held_i          (1'b0),
      .l1_spikes_i     ({(N_CORES * N_NPC) {1'b0}}),
      .cfg_threshold_i (16'd1000),
      .cfg_reset_i     (16'd0),
      .cfg_leak_i      (4'd3),
      .cfg_refractory_i(4'd2),
      .host_go_i       (1'b0),
      .host_code_i     ({CODE_W{1'b0}}),
      .rd_code_o       (rd_code),
      .rd_single_o     (rd_single),
      .rd_double_o     (rd_double),
      .spike_o         (spike),
      .invalid_o       (invalid),
      .uncorr_o        (uncorr),
      .corrected_o     (corrected),
      .new_mark_o      (new_mark),
      .mismatch_o      (mismatch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      phase <= '0;
    end else begin
      phase <= phase + 1'b1;
    end
  end

  int errors = 0;
  int cycle = 0;
  int high_cycles[$];

  // Record the cycles in which the mismatch output is high
  always @(posedge clk) begin
    if (rst_n) begin
      if (mismatch) high_cycles.push_back(cycle);
      cycle <= cycle + 1;
    end
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  // Flip one copy of the correctable flag of the weight memory
  task automatic flip_bank(int copy);
    case (copy)
      0: u_out.u_bank.u_single.copy0_reg = ~u_out.u_bank.u_single.copy0_reg;
      1: u_out.u_bank.u_single.copy1_reg = ~u_out.u_bank.u_single.copy1_reg;
      default: u_out.u_bank.u_single.copy2_reg = ~u_out.u_bank.u_single.copy2_reg;
    endcase
  endtask

  // Flip bit 3 of one copy of the membrane
  task automatic flip_membrane(int copy);
    case (copy)
      0: u_out.u_update.u_membrane.copy0_reg[3] = ~u_out.u_update.u_membrane.copy0_reg[3];
      1: u_out.u_update.u_membrane.copy1_reg[3] = ~u_out.u_update.u_membrane.copy1_reg[3];
      default: u_out.u_update.u_membrane.copy2_reg[3] = ~u_out.u_update.u_membrane.copy2_reg[3];
    endcase
  endtask

  // Upset the memory flag and the membrane with the given spacing in cycles. Every triplet of the
  // neuron must report its disagreement in the cycle of the upset, so the output is high in the
  // upset cycles only, one cycle for upsets that share a cycle.
  task automatic run_case(string label, int spacing);
    int first;
    int expected[$];
    repeat (3) @(negedge clk);
    high_cycles.delete();
    first = cycle;
    flip_bank(spacing % 3);
    expected.push_back(first);
    if (spacing > 0) begin
      repeat (spacing) @(negedge clk);
      expected.push_back(cycle);
    end
    flip_membrane((spacing + 1) % 3);
    repeat (4) @(negedge clk);
    $display("neuron_out_mismatch: %s: mismatch high in %0d cycles, expected %0d", label,
             high_cycles.size(), expected.size());
    if (high_cycles != expected) begin
      fail($sformatf("%s: mismatch high in cycles %p, expected %p", label, high_cycles, expected));
    end
  endtask

  initial begin
    $display("neuron_out_mismatch: memory flag and membrane upsets");
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init  = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    init = 1'b0;
    repeat (2 * TICK) @(negedge clk);
    if (high_cycles.size() != 0) fail("mismatch output high before any upset");

    run_case("same cycle", 0);
    run_case("adjacent cycles", 1);
    run_case("two cycles apart", 2);

    if (errors == 0) begin
      $display("PASS neuron_out_mismatch");
    end else begin
      $display("FAIL neuron_out_mismatch: %0d errors", errors);
    end
    $finish;
  end

endmodule
