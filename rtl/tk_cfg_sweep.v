// Background CRC sweep of the active set

`include "tk_defs.vh"

module tk_cfg_sweep (
    input clk,
    input rst_n,
    input local_rst_i,

    input own_i,
    input init_busy_i,
    input [31:0] cfg_crc_i,
    input [31:0] rb_word_i,

    output [`TK_CFG_INDEX_W-1:0] index_o,
    output                       crc_fault_o,
    output                       mismatch_o
);

  localparam IW = `TK_CFG_INDEX_W;
  localparam [IW-1:0] LAST_WORD = `TK_CFG_WORDS - 1;
  localparam CTRL_W = 2 * IW + 6;
  localparam [CTRL_W-1:0] CTRL_RESET = {{(2 * IW) {1'b0}}, 6'b000010};

  // Word in the read-back register and who selected it, triplicated, because
  // an upset position would fold a wrong word into two passes in a row
  wire [IW-1:0] index_q;
  wire [IW-1:0] word_index_q;
  wire          word_valid_q;
  wire          word_own_q;
  wire          clean_q;
  wire          mismatch_q;
  wire          armed_q;
  wire          fault_q;
  reg           mismatch_d;
  reg           armed_d;

  // Triplet mismatch flag
  wire          control_mismatch;

  // The running CRC spoils at most one pass, which the two-pass rule absorbs
  reg  [  31:0] crc_reg;

  wire [IW-1:0] index_next = (index_q == LAST_WORD) ? {IW{1'b0}} : index_q + 1'b1;
  wire          first_word = (word_index_q == {IW{1'b0}});
  wire          last_word = (word_index_q == LAST_WORD);
  wire [  31:0] crc_base = first_word ? 32'hFFFF_FFFF : crc_reg;
  wire [  31:0] crc_next;

  tk_cfg_crc u_crc (
      .crc_i (crc_base),
      .data_i(rb_word_i),
      .crc_o (crc_next)
  );

  // A pass counts only if the commit engine never borrowed the read-back port
  wire clean_next = (first_word | clean_q) & ~word_own_q & ~init_busy_i;
  wire pass_end = word_valid_q & last_word;
  wire pass_mismatch = pass_end & clean_next & (~crc_next != cfg_crc_i);
  wire pass_match = pass_end & clean_next & (~crc_next == cfg_crc_i);
  wire sweep_reset = ~rst_n | local_rst_i;

  // Report a mismatch seen on two passes in a row, once until a pass matches.
  // A copy forgets a mismatch seen before it, as CFG_CRC changes with the copy.
  always @(*) begin
    mismatch_d = mismatch_q & ~word_own_q;
    armed_d = armed_q;
    if (pass_match) begin
      mismatch_d = 1'b0;
      armed_d = 1'b1;
    end else if (pass_mismatch) begin
      mismatch_d = 1'b1;
      if (mismatch_q) armed_d = 1'b0;
    end
  end

  tk_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE(CTRL_RESET)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i(local_rst_i ? CTRL_RESET : {
        index_next,
        index_q,
        1'b1,
        own_i,
        word_valid_q ? clean_next : clean_q,
        mismatch_d,
        armed_d,
        pass_mismatch & mismatch_q & armed_q
      }),
      .q_o({
        index_q, word_index_q, word_valid_q, word_own_q, clean_q, mismatch_q, armed_q, fault_q
      }),
      .mismatch_o(control_mismatch)
  );

  always @(posedge clk) begin
    if (sweep_reset) crc_reg <= 32'hFFFF_FFFF;
    else if (word_valid_q) crc_reg <= crc_next;
  end

  assign index_o = index_q;
  assign crc_fault_o = fault_q;
  assign mismatch_o = control_mismatch;

endmodule
