// Triplicated active configuration set

`include "tk_defs.vh"

module tk_cfg_active #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,

    input                       load_i,
    input [`TK_CFG_INDEX_W-1:0] load_index_i,
    input [               31:0] load_data_i,
    input                       load_keep_i,

    input  [`TK_CFG_INDEX_W-1:0] rb_index_i,
    output [               31:0] rb_word_o,

    output [`TK_CFG_WORDS*32-1:0] words_o,
    output                        mismatch_o
);

  `include "tk_cfg_map.vh"

  localparam WORDS = `TK_CFG_WORDS;

  // Triplet mismatch flags
  wire [WORDS-1:0] word_mismatch;

  // Find the place of the set bit of a given rank in a mask
  function automatic integer tk_cfg_place;
    input [31:0] mask;
    input integer rank;
    integer bit_index;
    integer count;
    begin
      tk_cfg_place = 0;
      count = 0;
      for (bit_index = 0; bit_index < 32; bit_index = bit_index + 1) begin
        if (mask[bit_index]) begin
          if (count == rank) tk_cfg_place = bit_index;
          count = count + 1;
        end
      end
    end
  endfunction

  // Keep the generate scopes flat, because nested conditional scopes per bit
  // make some simulators elaborate this set very slowly
  genvar word;
  genvar position;
  genvar slot;
  generate
    for (word = 0; word < WORDS; word = word + 1) begin : g_word
      localparam [31:0] MASK = tk_cfg_mask(word);
      localparam [31:0] KEEP = tk_cfg_keep(word);
      localparam integer WIDTH = tk_cfg_popcount(MASK);
      localparam [31:0] RESET_PACKED = tk_cfg_pack(tk_cfg_default(word), MASK);

      if (WIDTH == 0) begin : g_unmapped
        assign words_o[32*word+:32] = 32'd0;
        assign word_mismatch[word]  = 1'b0;
      end else begin : g_mapped
        wire [31:0] word_q;
        wire [WIDTH-1:0] packed_d;
        wire [WIDTH-1:0] packed_q;
        wire word_load = load_i & (load_index_i == word);

        // Unpack the triplet into the word
        for (position = 0; position < 32; position = position + 1) begin : g_bit
          localparam integer SLOT = MASK[position] ? tk_cfg_rank(MASK, position) : 0;
          assign word_q[position] = MASK[position] ? packed_q[SLOT] : 1'b0;
        end

        // Pack the fields into the triplet, keeping the ground overrides on a safe load
        for (slot = 0; slot < WIDTH; slot = slot + 1) begin : g_slot
          localparam integer POSITION = tk_cfg_place(MASK, slot);
          assign packed_d[slot] = (KEEP[POSITION] && load_keep_i) ? word_q[POSITION] :
              load_data_i[POSITION];
        end

        tk_tmr_reg #(
            .WIDTH      (WIDTH),
            .RESET_VALUE(RESET_PACKED[WIDTH-1:0])
        ) u_word (
            .clk       (clk),
            .rst_n     (rst_n),
            .load_i    (word_load),
            .d_i       (packed_d),
            .q_o       (packed_q),
            .mismatch_o(word_mismatch[word])
        );

        assign words_o[32*word+:32] = word_q;
      end
    end
  endgenerate

  // Register the read-back word for the CRC, reading zero past the set. It is
  // triplicated because the commit folds it into the CFG_CRC that it stores.
  localparam TABLE_WORDS = 1 << `TK_CFG_INDEX_W;

  wire [TABLE_WORDS*32-1:0] rb_table = {{((TABLE_WORDS - WORDS) * 32) {1'b0}}, words_o};

  wire rb_word_mismatch;

  tk_tmr_reg #(
      .WIDTH(32)
  ) u_rb_word (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (rb_table[32*rb_index_i+:32]),
      .q_o       (rb_word_o),
      .mismatch_o(rb_word_mismatch)
  );

  assign mismatch_o = (|word_mismatch) | rb_word_mismatch;

  // N_OUT sizes no field of the set
  wire unused_ok = &{1'b0, N_OUT[0]};

endmodule
