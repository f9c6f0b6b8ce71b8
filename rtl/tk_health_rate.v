// Rate memory of the health monitor

module tk_health_rate #(
    parameter DEPTH = 192
) (
    input clk,
    input rst_n,

    input rd_en_i,
    input [$clog2(DEPTH)-1:0] rd_addr_i,
    input [7:0] rd_index_i,
    input rd_sweep_i,
    output [24:0] count_o,
    output [23:0] last_o,
    output [15:0] high_o,
    output [2:0] double_err_o,
    output [2:0] single_err_o,
    output stale_o,

    input wr_en_i,
    input [$clog2(DEPTH)-1:0] wr_addr_i,
    input [7:0] wr_index_i,
    input wr_sweep_i,
    input [24:0] wr_count_i,
    input [23:0] wr_last_i,
    input [15:0] wr_high_i,

    output mismatch_o
);

  `include "tk_secded_width.vh"

  // Each word is SEC-DED coded in its own 32-bit slice of the memory. The codes of the count
  // and the last count also cover the readout index, which they do not store. The high-time
  // word stores the index and the parity of the sweep that wrote it under its own code, so a
  // record of another readout, from a misplaced write or from the bypass of the RAM wrapper,
  // always reads as uncorrectable, and a write-back that never happened reads as stale.
  localparam INDEX_W = 8;
  localparam COUNT_W = 25;
  localparam LAST_W = 24;
  localparam HIGH_W = 17;
  localparam COUNT_CHK_W = tk_secded_chk_w(COUNT_W + INDEX_W);
  localparam LAST_CHK_W = tk_secded_chk_w(LAST_W + INDEX_W);
  localparam HIGH_CHK_W = tk_secded_chk_w(HIGH_W + INDEX_W);
  localparam COUNT_CODE_W = COUNT_W + COUNT_CHK_W;
  localparam LAST_CODE_W = LAST_W + LAST_CHK_W;
  localparam HIGH_CODE_W = HIGH_W + INDEX_W + HIGH_CHK_W;
  localparam SLICE_W = 32;
  localparam COUNT_LSB = 0;
  localparam LAST_LSB = SLICE_W;
  localparam HIGH_LSB = 2 * SLICE_W;
  localparam WORD_W = 2 * SLICE_W + HIGH_CODE_W;

  // Encode the write-back with its index, and store the data and check bits
  wire [COUNT_CODE_W+INDEX_W-1:0] wr_count_full;
  wire [LAST_CODE_W+INDEX_W-1:0] wr_last_full;
  wire [HIGH_CODE_W-1:0] wr_high_code;

  tk_secded_enc #(
      .DATA_W(COUNT_W + INDEX_W)
  ) u_count_enc (
      .data_i({wr_count_i, wr_index_i}),
      .code_o(wr_count_full)
  );

  tk_secded_enc #(
      .DATA_W(LAST_W + INDEX_W)
  ) u_last_enc (
      .data_i({wr_last_i, wr_index_i}),
      .code_o(wr_last_full)
  );

  tk_secded_enc #(
      .DATA_W(HIGH_W + INDEX_W)
  ) u_high_enc (
      .data_i({wr_sweep_i, wr_high_i, wr_index_i}),
      .code_o(wr_high_code)
  );

  wire [COUNT_CODE_W-1:0] wr_count_code = wr_count_full[COUNT_CODE_W+INDEX_W-1:INDEX_W];
  wire [LAST_CODE_W-1:0] wr_last_code = wr_last_full[LAST_CODE_W+INDEX_W-1:INDEX_W];

  /* verilator lint_off UNUSEDSIGNAL */  // the index bits of these two codes are not stored
  wire [2*INDEX_W-1:0] unused_index = {wr_count_full[INDEX_W-1:0], wr_last_full[INDEX_W-1:0]};
  /* verilator lint_on UNUSEDSIGNAL */

  reg [WORD_W-1:0] wr_data;

  always @* begin
    wr_data = {WORD_W{1'b0}};
    wr_data[COUNT_LSB+:COUNT_CODE_W] = wr_count_code;
    wr_data[LAST_LSB+:LAST_CODE_W] = wr_last_code;
    wr_data[HIGH_LSB+:HIGH_CODE_W] = wr_high_code;
  end

  wire [WORD_W-1:0] rd_data;

  tk_ram_1r1w #(
      .DEPTH(DEPTH),
      .WIDTH(WORD_W)
  ) u_rate_ram (
      .clk       (clk),
      .rst_n     (rst_n),
      .rd_en_i   (rd_en_i),
      .rd_addr_i (rd_addr_i),
      .rd_data_o (rd_data),
      .wr_en_i   (wr_en_i),
      .wr_addr_i (wr_addr_i),
      .wr_data_i (wr_data),
      .mismatch_o(mismatch_o)
  );

  // Register the macro output before any logic. Loading it in every cycle keeps a single
  // upset of a load enable from handing one readout another readout's word.
  reg [WORD_W-1:0] rd_q_reg;

  always @(posedge clk) begin
    rd_q_reg <= rd_data;
  end

  // The count fills its slice, the last count leaves one bit
  wire [HIGH_LSB-LAST_LSB-LAST_CODE_W-1:0] unused_pad = rd_q_reg[HIGH_LSB-1:LAST_LSB+LAST_CODE_W];

  // Decode the three words with the expected index in their own stage
  wire [COUNT_CODE_W-1:0] count_code = rd_q_reg[COUNT_LSB+:COUNT_CODE_W];
  wire [LAST_CODE_W-1:0] last_code = rd_q_reg[LAST_LSB+:LAST_CODE_W];
  wire [HIGH_CODE_W-1:0] high_code = rd_q_reg[HIGH_LSB+:HIGH_CODE_W];
  wire [COUNT_W+INDEX_W-1:0] count_data;
  wire [LAST_W+INDEX_W-1:0] last_data;
  wire [HIGH_W+INDEX_W-1:0] high_data;
  wire [2:0] code_double;

  wire [2:0] code_single;

  tk_secded_dec #(
      .DATA_W(COUNT_W + INDEX_W)
  ) u_count_dec (
      .code_i      ({count_code[COUNT_CODE_W-1:COUNT_W], count_code[COUNT_W-1:0], rd_index_i}),
      .data_o      (count_data),
      .single_err_o(code_single[0]),
      .double_err_o(code_double[0])
  );

  tk_secded_dec #(
      .DATA_W(LAST_W + INDEX_W)
  ) u_last_dec (
      .code_i      ({last_code[LAST_CODE_W-1:LAST_W], last_code[LAST_W-1:0], rd_index_i}),
      .data_o      (last_data),
      .single_err_o(code_single[1]),
      .double_err_o(code_double[1])
  );

  tk_secded_dec #(
      .DATA_W(HIGH_W + INDEX_W)
  ) u_high_dec (
      .code_i      (high_code),
      .data_o      (high_data),
      .single_err_o(code_single[2]),
      .double_err_o(code_double[2])
  );

  // A stored index of another readout makes the whole record uncorrectable. An error that
  // a code places in an implied index means that word belongs to another readout.
  wire foreign = high_data[INDEX_W-1:0] != rd_index_i;

  assign double_err_o[0] = code_double[0] || foreign || (count_data[INDEX_W-1:0] != rd_index_i);
  assign double_err_o[1] = code_double[1] || foreign || (last_data[INDEX_W-1:0] != rd_index_i);
  assign double_err_o[2] = code_double[2] || foreign;
  assign single_err_o = code_single;
  assign count_o = count_data[INDEX_W+:COUNT_W];
  assign last_o = last_data[INDEX_W+:LAST_W];
  assign high_o = high_data[INDEX_W+:HIGH_W-1];
  assign stale_o = high_data[HIGH_W+INDEX_W-1] != rd_sweep_i;

endmodule
