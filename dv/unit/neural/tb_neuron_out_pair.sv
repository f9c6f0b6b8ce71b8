// Layer-2 pair register upsets

`include "tk_defs.vh"

module tb_neuron_out_pair;

  localparam N_CORES = `TK_N_CORES;
  localparam N_NPC = `TK_N_NPC;
  localparam SW = `TK_TICK_W;
  localparam TICK = `TK_TICK;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam INIT_CYCLES = TICK + 4;
  localparam PAIR_W = `TK_WEIGHT_W + 1;
  localparam PHASE_UPDATE = 9;

  // The pair sums are a triplet, so one upset in a copy leaves the tick input unchanged and
  // raises the mismatch flag for exactly one cycle
  localparam MAX_INPUT_DIFF = 0;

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
  int mismatch_cycles = 0;

  always @(posedge clk) begin
    if (rst_n) mismatch_cycles <= mismatch_cycles + int'(mismatch);
  end

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  // Membrane as a signed value
  function automatic int membrane();
    return int'($signed(u_out.u_update.membrane_reg));
  endfunction

  task automatic to_phase(int p);
    do @(negedge clk); while (int'(u_out.phase) != p);
  endtask

  // Flip one bit of one copy of a pair sum in the middle of a tick, then read the membrane after
  // the update. Every weight is zero and no spike comes, so the upset-free membrane stays 0.
  task automatic run_case(int pair, int bit_index, int copy);
    int diff;
    int index = pair * PAIR_W + bit_index;
    to_phase(12);
    if (membrane() != 0)
      fail($sformatf("membrane is %0d before the upset, expected 0", membrane()));
    if (mismatch_cycles != 0)
      fail($sformatf("mismatch flag high in %0d cycles before the upset", mismatch_cycles));
    $display("neuron_out_pair_upset: flip bit %0d of copy %0d of pair %0d at phase 12", bit_index,
             copy, pair);
    case (copy)
      0: u_out.u_pair.copy0_reg[index] = ~u_out.u_pair.copy0_reg[index];
      1: u_out.u_pair.copy1_reg[index] = ~u_out.u_pair.copy1_reg[index];
      default: u_out.u_pair.copy2_reg[index] = ~u_out.u_pair.copy2_reg[index];
    endcase
    to_phase(PHASE_UPDATE + 1);
    if (mismatch_cycles != 1)
      fail($sformatf("mismatch flag high in %0d cycles after the upset, not 1", mismatch_cycles));
    diff = membrane();
    $display("neuron_out_pair_upset: membrane after the update %0d, upset-free 0", diff);
    if (diff > MAX_INPUT_DIFF || diff < -MAX_INPUT_DIFF) begin
      fail($sformatf(
           "bit %0d of pair %0d moved the tick input by %0d, more than one spike (%0d)",
           bit_index,
           pair,
           diff,
           MAX_INPUT_DIFF
           ));
    end
    if (spike) fail("the neuron fired, which the upset-free run never does");
  endtask

  // Reset and write the zero rows
  task automatic restart();
    rst_n = 1'b0;
    init = 1'b0;
    mismatch_cycles = 0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init  = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    init = 1'b0;
    repeat (4 * TICK) @(negedge clk);
    if (membrane() != 0) fail("membrane not 0 after the zero rows");
  endtask

  initial begin
    $display("neuron_out_pair_upset: %0d pairs of %0d bits", N_NPC / 2, PAIR_W);

    // A flip within one weight's range, then the sign bit of the pair sum
    restart();
    run_case(0, 5, 0);
    restart();
    run_case(1, 6, 1);
    restart();
    run_case(3, 6, 2);

    if (errors == 0) begin
      $display("PASS neuron_out_pair_upset");
    end else begin
      $display("FAIL neuron_out_pair_upset: %0d errors", errors);
    end
    $finish;
  end

endmodule
