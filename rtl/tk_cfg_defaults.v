// Configuration word tables

`include "tk_defs.vh"

module tk_cfg_defaults #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input  [`TK_CFG_INDEX_W-1:0] index_i,
    output [               31:0] default_o,
    output [               31:0] mask_o,
    output                       mapped_o
);

  `include "tk_cfg_map.vh"

  localparam WORDS = `TK_CFG_WORDS;
  localparam [`TK_CFG_INDEX_W-1:0] WORD_COUNT = `TK_CFG_WORDS;

  wire [WORDS*32-1:0] default_table;
  wire [WORDS*32-1:0] mask_table;
  wire [   WORDS-1:0] mapped_table;

  // Build the constant tables
  genvar word;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [31:0] WORD_DEFAULT = tk_cfg_default(word);
      localparam [31:0] WORD_MASK = tk_cfg_mask(word);
      assign default_table[32*word+:32] = WORD_DEFAULT;
      assign mask_table[32*word+:32]    = WORD_MASK;
      assign mapped_table[word]         = (WORD_MASK != 32'd0);
    end
  endgenerate

  // Look up the word, unmapped past the set
  wire in_set = (index_i < WORD_COUNT);

  assign default_o = in_set ? default_table[32*index_i+:32] : 32'd0;
  assign mask_o    = in_set ? mask_table[32*index_i+:32] : 32'd0;
  assign mapped_o  = in_set & mapped_table[index_i];

  // N_OUT sizes no field of the set
  wire unused_ok = &{1'b0, N_OUT[0]};

endmodule
