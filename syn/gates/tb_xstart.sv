// Reset from unknown state at gate level

`timescale 1ns / 1ps
`include "tk_defs.vh"

module tb_xstart;

  localparam N_TILES = `TK_N_TILES;
  localparam N_TOWERS = `TK_N_TOWERS;
  localparam RESET_CYCLES = 16;
  localparam SYNC_CYCLES = 4;
  localparam CHECK_CYCLES = 2000;

  reg clk = 1'b0;
  reg rst_n = 1'b0;
  wire [31:0] s_apb_prdata;
  wire s_apb_pready;
  wire s_apb_pslverr;
  wire trigger_accept_o;
  wire m_axis_tvalid;
  wire [31:0] m_axis_tdata;
  wire m_axis_tlast;
  wire fault_irq_o;

  tk_top dut (
      .clk                 (clk),
      .rst_n               (rst_n),
      .readout_i           ({2 * N_TILES{1'b0}}),
      .link_data_i         ({8 * N_TOWERS{1'b0}}),
      .pps_i               (1'b0),
      .mission_time_i      (32'd0),
      .mission_time_valid_i(1'b0),
      .busy_i              (1'b0),
      .s_apb_psel          (1'b0),
      .s_apb_penable       (1'b0),
      .s_apb_pwrite        (1'b0),
      .s_apb_paddr         ({`TK_APB_ADDR_W{1'b0}}),
      .s_apb_pwdata        (32'd0),
      .s_apb_pstrb         (4'd0),
      .s_apb_pprot         (3'd0),
      .s_apb_prdata        (s_apb_prdata),
      .s_apb_pready        (s_apb_pready),
      .s_apb_pslverr       (s_apb_pslverr),
      .trigger_accept_o    (trigger_accept_o),
      .m_axis_tvalid       (m_axis_tvalid),
      .m_axis_tready       (1'b1),
      .m_axis_tdata        (m_axis_tdata),
      .m_axis_tlast        (m_axis_tlast),
      .fault_irq_o         (fault_irq_o)
  );

  always #5.21 clk = ~clk;

  wire [5:0] controls = {
    m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr, trigger_accept_o, fault_irq_o
  };

  integer cycle;
  integer first_known;
  integer errors;

  initial begin
    errors = 0;
    first_known = -1;
    $display("tb_xstart: reset held for %0d cycles from unknown state", RESET_CYCLES);

    // Hold reset and note when the outputs settle
    for (cycle = 0; cycle < RESET_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (first_known < 0 && ^controls !== 1'bx) first_known = cycle;
    end
    rst_n = 1'b1;
    $display("tb_xstart: control outputs first known in reset cycle %0d", first_known);

    // Check every control output after the reset synchronizer
    for (cycle = 0; cycle < SYNC_CYCLES + CHECK_CYCLES; cycle = cycle + 1) begin
      @(posedge clk);
      #1;
      if (cycle >= SYNC_CYCLES && ^controls === 1'bx) begin
        errors = errors + 1;
        if (errors <= 10) begin
          $display("tb_xstart: cycle %0d after reset: TVALID %b TLAST %b PREADY %b PSLVERR %b accept %b irq %b",
                   cycle, m_axis_tvalid, m_axis_tlast, s_apb_pready, s_apb_pslverr,
                   trigger_accept_o, fault_irq_o);
        end
      end
    end

    if (errors == 0) begin
      $display("tb_xstart: %0d cycles after reset with every control output known", CHECK_CYCLES);
      $display("PASS tb_xstart");
    end else begin
      $display("FAIL tb_xstart: %0d cycles with an unknown control output", errors);
      $error("unknown control output after reset");
    end
    $finish;
  end

endmodule
