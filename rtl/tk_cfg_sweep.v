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

    output reg [`TK_CFG_INDEX_W-1:0] index_o,
    output reg                       crc_fault_o,
    output reg                       heartbeat_o
);

  localparam IW = `TK_CFG_INDEX_W;
  localparam [IW-1:0] LAST_WORD = `TK_CFG_WORDS - 1;
  localparam HEARTBEAT_W = 5;

  wire          sweep_reset = ~rst_n | local_rst_i;

  // Word in the read-back register and who selected it
  reg  [IW-1:0] word_index_reg;
  reg           word_valid_reg;
  reg           word_own_reg;
  reg  [  31:0] crc_reg;
  reg           clean_reg;
  reg           mismatch_reg;
  reg           armed_reg;

  wire [IW-1:0] index_next = (index_o == LAST_WORD) ? {IW{1'b0}} : index_o + 1'b1;
  wire          first_word = (word_index_reg == {IW{1'b0}});
  wire          last_word = (word_index_reg == LAST_WORD);
  wire [  31:0] crc_base = first_word ? 32'hFFFF_FFFF : crc_reg;
  wire [  31:0] crc_next;

  tk_cfg_crc u_crc (
      .crc_i (crc_base),
      .data_i(rb_word_i),
      .crc_o (crc_next)
  );

  // A pass counts only if the commit engine never borrowed the read-back port
  wire clean_next = (first_word | clean_reg) & ~word_own_reg & ~init_busy_i;
  wire pass_end = word_valid_reg & last_word;
  wire pass_mismatch = pass_end & clean_next & (~crc_next != cfg_crc_i);
  wire pass_match = pass_end & clean_next & (~crc_next == cfg_crc_i);

  always @(posedge clk) begin
    if (sweep_reset) begin
      index_o <= {IW{1'b0}};
      word_index_reg <= {IW{1'b0}};
      word_valid_reg <= 1'b0;
      word_own_reg <= 1'b0;
      crc_reg <= 32'hFFFF_FFFF;
      clean_reg <= 1'b0;
      mismatch_reg <= 1'b0;
      armed_reg <= 1'b1;
      crc_fault_o <= 1'b0;
      heartbeat_o <= 1'b0;
    end else begin
      index_o <= index_next;
      word_index_reg <= index_o;
      word_valid_reg <= 1'b1;
      word_own_reg <= own_i;
      heartbeat_o <= (index_next[HEARTBEAT_W-1:0] == {HEARTBEAT_W{1'b0}});
      crc_fault_o <= 1'b0;
      if (word_valid_reg) begin
        crc_reg   <= crc_next;
        clean_reg <= clean_next;
      end

      // Report a mismatch seen on two passes in a row, once until a pass matches
      if (pass_match) begin
        mismatch_reg <= 1'b0;
        armed_reg <= 1'b1;
      end else if (pass_mismatch) begin
        mismatch_reg <= 1'b1;
        if (mismatch_reg && armed_reg) begin
          crc_fault_o <= 1'b1;
          armed_reg   <= 1'b0;
        end
      end
    end
  end

endmodule
