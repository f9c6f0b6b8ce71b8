// Layer-2 weight scrub counts

`include "tk_defs.vh"

`ifndef TB_RAM_MEM
`define TB_RAM_MEM u_ram.g_macro.g_slice[0].g_64.u_macro.mem
`endif

module tb_neuron_out_scrub;

  localparam N_CORES = `TK_N_CORES;
  localparam N_NPC = `TK_N_NPC;
  localparam SW = `TK_TICK_W;
  localparam TICK = `TK_TICK;
  localparam DW = `TK_ROW_DATA_W;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam INIT_CYCLES = TICK + 4;

  // Row r is read at phase 4 + r, and a host write to it is issued one phase earlier
  localparam READ_OFFSET = 4;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  reg init = 1'b0;
  reg local_rst = 1'b0;
  reg host_go = 1'b0;
  reg [DW-1:0] host_data = '0;
  reg [SW-1:0] phase = '0;

  wire [CODE_W-1:0] host_code;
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

  tk_secded_enc #(
      .DATA_W(DW)
  ) u_host_enc (
      .data_i(host_data),
      .code_o(host_code)
  );

  tk_neuron_out #(
      .N_CORES(N_CORES),
      .N_NPC  (N_NPC)
  ) u_out (
      .clk             (clk),
      .rst_n           (rst_n),
      .local_rst_i     (local_rst),
      .init_i          (init),
      .phase_next_i    (phase + 1'b1),
      .clear_i         (local_rst),
      .held_i          (local_rst),
      .l1_spikes_i     ({(N_CORES * N_NPC) {1'b0}}),
      .cfg_threshold_i (16'd1000),
      .cfg_reset_i     (16'd0),
      .cfg_leak_i      (4'd3),
      .cfg_refractory_i(4'd2),
      .host_go_i       (host_go),
      .host_code_i     (host_code),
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

  // Count correction pulses
  int corrections = 0;

  always @(posedge clk) begin
    if (rst_n && corrected) corrections <= corrections + 1;
  end

  int errors = 0;

  task automatic fail(string msg);
    errors++;
    $display("ERROR: %s", msg);
  endtask

  task automatic to_phase(int p);
    do @(negedge clk); while (int'(u_out.phase) != p);
  endtask

  // Reset and write the zero rows
  task automatic restart();
    rst_n = 1'b0;
    init  = 1'b0;
    repeat (4) @(posedge clk);
    @(negedge clk);
    rst_n = 1'b1;
    init  = 1'b1;
    repeat (INIT_CYCLES) @(negedge clk);
    init = 1'b0;
    repeat (4 * TICK) @(negedge clk);
    corrections = 0;
  endtask

  // Flip one stored bit of a row, then wait until the corrected row is held for write-back
  task automatic plant_error(int row, int bit_index);
    logic [63:0] word;
    word = u_out.u_bank.`TB_RAM_MEM[row];
    word[bit_index] = ~word[bit_index];
    u_out.u_bank.`TB_RAM_MEM[row] = word;
    do @(negedge clk); while (!u_out.u_bank.scrub_valid_reg);
    if (int'(u_out.u_bank.scrub_slot_reg) != row) fail("write-back held for another row");
  endtask

  // Stored word of a row, without the unused top bit
  function automatic logic [CODE_W-1:0] stored(int row);
    logic [63:0] word;
    word = u_out.u_bank.`TB_RAM_MEM[row];
    return word[CODE_W-1:0];
  endfunction

  // A write-back that is done, counted once
  task automatic case_alone(int row);
    restart();
    plant_error(row, 11);
    repeat (2 * TICK) @(negedge clk);
    $display("neuron_out_scrub: alone: %0d corrections, row %0d stored %h", corrections, row,
             stored(row));
    if (stored(row) != {CODE_W{1'b0}}) fail("alone: the row was not written back corrected");
    if (corrections != 1)
      fail($sformatf("alone: %0d corrections counted, expected 1", corrections));
  endtask

  // A host write of the row in the slot of its write-back, which the specification gives as
  // the host write kept and the write-back dropped. A correction is counted when its
  // write-back is done, so none is counted.
  task automatic case_host_write(int row);
    restart();
    plant_error(row, 11);
    to_phase(row + READ_OFFSET - 1);
    if (!u_out.u_bank.scrub_hit) fail("host write: the write-back is not due in the host's slot");
    host_data = DW'(56'h0000_0000_0000_0100);
    host_go   = 1'b1;
    @(negedge clk);
    host_go = 1'b0;
    repeat (2 * TICK) @(negedge clk);
    $display("neuron_out_scrub: host write: %0d corrections, row %0d stored %h, host word %h",
             corrections, row, stored(row), host_code);
    if (stored(row) != host_code) fail("host write: the host row was not kept");
    if (corrections != 0) begin
      fail($sformatf(
           "host write: %0d corrections counted for a write-back that was dropped", corrections));
    end
  endtask

  // A local reset between the load of the write-back and its slot. The row is corrected again
  // after the reset and written back once, so one correction is counted.
  task automatic case_local_reset(int row);
    restart();
    plant_error(row, 11);
    local_rst = 1'b1;
    repeat (2) @(negedge clk);
    local_rst = 1'b0;
    repeat (3 * TICK) @(negedge clk);
    $display("neuron_out_scrub: local reset: %0d corrections, row %0d stored %h", corrections, row,
             stored(row));
    if (stored(row) != {CODE_W{1'b0}}) fail("local reset: the row was not written back corrected");
    if (corrections != 1) begin
      fail($sformatf("local reset: %0d corrections counted for one write-back", corrections));
    end
  endtask

  initial begin
    $display("neuron_out_scrub: one layer-2 output neuron, %0d rows", N_CORES);
    case_alone(5);
    case_host_write(6);
    case_local_reset(7);
    if (errors == 0) begin
      $display("PASS neuron_out_scrub_count");
    end else begin
      $display("FAIL neuron_out_scrub_count: %0d errors", errors);
    end
    $finish;
  end

endmodule
