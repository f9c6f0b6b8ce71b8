// Shadow set memory with SEC-DED

`include "tk_defs.vh"

module tk_cfg_shadow #(
    parameter CODE_W = 39
) (
    input clk,
    input rst_n,

    input                       en_i,
    input                       we_i,
    input [`TK_CFG_INDEX_W-1:0] index_i,
    input [               31:0] wdata_i,
    input                       code_we_i,
    input [         CODE_W-1:0] code_i,

    output                  rd_valid_o,
    output     [      31:0] rd_data_o,
    output                  rd_single_o,
    output                  rd_double_o,
    output reg [CODE_W-1:0] rd_code_o,

    input scrub_result_i,
    input scrub_double_i,

    output [`TK_SMALL_CNT_W-1:0] corrected_o,
    output [`TK_SMALL_CNT_W-1:0] uncorrectable_o,
    output                       error_seen_o,
    output                       mismatch_o
);

  `include "tk_secded_width.vh"

  localparam DATA_W = 32;

  generate
    if (CODE_W != DATA_W + tk_secded_chk_w(DATA_W)) begin : g_bad_code_w
      $error("tk_cfg_shadow needs CODE_W equal to the SEC-DED code width of 32 bits");
    end
  endgenerate
  localparam DEPTH = 512;
  localparam CNT_W = `TK_SMALL_CNT_W;

  // Encode and store
  wire [CODE_W-1:0] write_code;
  wire [CODE_W-1:0] ram_rdata;

  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_enc (
      .data_i(wdata_i),
      .code_o(write_code)
  );

  tk_ram_sp #(
      .DEPTH    (DEPTH),
      .WIDTH    (CODE_W),
      .USE_MACRO(1)
  ) u_ram (
      .clk    (clk),
      .en_i   (en_i),
      .we_i   (we_i),
      .addr_i (index_i),
      .wdata_i(code_we_i ? code_i : write_code),
      .rdata_o(ram_rdata)
  );

  // Follow each read with a triplicated valid flag, because a lost flag holds a
  // host read with PREADY low and a false one loads a word during a commit
  wire read_d1;
  wire read_d2;
  wire read_valid;
  wire mismatch_valid;
  wire mismatch_data;
  wire mismatch_single;

  tk_tmr_reg #(
      .WIDTH(3)
  ) u_read_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({en_i & ~we_i, read_d1, read_d2}),
      .q_o       ({read_d1, read_d2, read_valid}),
      .mismatch_o(mismatch_valid)
  );

  // Register the macro output before decoding
  reg [CODE_W-1:0] code_reg;

  always @(posedge clk) begin
    if (read_d1) code_reg <= ram_rdata;
  end

  // Decode and register the word
  wire [DATA_W-1:0] dec_data;
  wire              dec_single;
  wire              dec_double;
  wire [CODE_W-1:0] dec_code;

  tk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i      (code_reg),
      .data_o      (dec_data),
      .single_err_o(dec_single),
      .double_err_o(dec_double)
  );

  // Re-encode the corrected word for a scrub write-back
  tk_secded_enc #(
      .DATA_W(DATA_W)
  ) u_reenc (
      .data_i(dec_data),
      .code_o(dec_code)
  );

  // Hold two copies of the uncorrectable flag and report only when they agree,
  // because this flag raises a fault and a safe load on its own
  reg double_reg;
  reg double_copy_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      double_reg <= 1'b0;
      double_copy_reg <= 1'b0;
    end else begin
      double_reg <= read_d2 & dec_double;
      double_copy_reg <= read_d2 & dec_double;
    end
  end

  // Triplicate the corrected flag, because it steps CFG_ECC and starts a scrub write-back
  tk_tmr_reg #(
      .WIDTH(1)
  ) u_read_single (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (read_d2 & dec_single & ~dec_double),
      .q_o       (rd_single_o),
      .mismatch_o(mismatch_single)
  );

  assign rd_valid_o  = read_valid;
  assign rd_double_o = double_reg & double_copy_reg;

  // Triplicate the read word, because a commit copies it into the active set
  tk_tmr_reg #(
      .WIDTH(DATA_W)
  ) u_read_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (read_d2),
      .d_i       (dec_data),
      .q_o       (rd_data_o),
      .mismatch_o(mismatch_data)
  );

  always @(posedge clk) begin
    if (read_d2) rd_code_o <= dec_code;
  end

  // Scrub reads count in their own register
  wire             host_single = rd_single_o & ~scrub_result_i;
  wire             host_double = rd_double_o & ~scrub_result_i;

  // Count corrected and uncorrectable reads
  wire [CNT_W-1:0] corrected_q;
  wire [CNT_W-1:0] uncorrectable_q;
  wire             seen_q;

  // Triplet mismatch flags
  wire             mismatch_corrected;
  wire             mismatch_uncorrectable;
  wire             mismatch_seen;

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_corrected (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (corrected_q + {{(CNT_W - 1) {1'b0}}, host_single}),
      .q_o       (corrected_q),
      .mismatch_o(mismatch_corrected)
  );

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_uncorrectable (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (uncorrectable_q + {{(CNT_W - 1) {1'b0}}, host_double}),
      .q_o       (uncorrectable_q),
      .mismatch_o(mismatch_uncorrectable)
  );

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_seen (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (seen_q | host_double | scrub_double_i),
      .q_o       (seen_q),
      .mismatch_o(mismatch_seen)
  );

  assign corrected_o = corrected_q;
  assign uncorrectable_o = uncorrectable_q;
  assign error_seen_o = seen_q;
  assign mismatch_o = mismatch_valid | mismatch_data | mismatch_single | mismatch_corrected |
      mismatch_uncorrectable | mismatch_seen;

endmodule
