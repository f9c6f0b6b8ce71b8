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

  // Cover every index value, so no read passes the end of a table
  localparam TABLE_WORDS = 1 << `TK_CFG_INDEX_W;

  wire [TABLE_WORDS*32-1:0] default_table;
  wire [TABLE_WORDS*32-1:0] mask_table;
  wire [   TABLE_WORDS-1:0] mapped_table;

  // Build the constant tables, zero past the set
  genvar word;
  generate
    for (word = 0; word < TABLE_WORDS; word = word + 1) begin : g_word
      localparam [31:0] WORD_DEFAULT = (word < `TK_CFG_WORDS) ? tk_cfg_default(word) : 32'd0;
      localparam [31:0] WORD_MASK = (word < `TK_CFG_WORDS) ? tk_cfg_mask(word) : 32'd0;
      assign default_table[32*word+:32] = WORD_DEFAULT;
      assign mask_table[32*word+:32]    = WORD_MASK;
      assign mapped_table[word]         = (WORD_MASK != 32'd0);
    end
  endgenerate

  // Look up the word
  assign default_o = default_table[32*index_i+:32];
  assign mask_o    = mask_table[32*index_i+:32];
  assign mapped_o  = mapped_table[index_i];

  // N_OUT sizes no field of the set
  wire unused_ok = &{1'b0, N_OUT[0]};

endmodule
