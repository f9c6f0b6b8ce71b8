// Tiaki-TRG event output

`include "tk_defs.vh"

module tk_evt_out #(
    parameter N_ENG = `TK_N_ENG,
    parameter N_OUT = `TK_N_OUT
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input acc_stb_i,
    input [`TK_CNT_W-1:0] event_number_i,
    input [`TK_TAG_W-1:0] time_tag_i,
    input [N_ENG-1:0] fired_i,
    input [N_ENG-1:0] passed_i,
    input [N_OUT-1:0] neural_i,
    input [`TK_SUM_W-1:0] summary_i,
    input [`TK_MODE_W-1:0] mode_i,
    input [`TK_LAT_W-1:0] latency_i,

    output msg_room_o,

    output m_axis_tvalid,
    input m_axis_tready,
    output [31:0] m_axis_tdata,
    output m_axis_tlast,

    output queue_corrected_o,
    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam SLOTS = `TK_MSG_SLOTS;
  localparam PTR_W = 2;
  localparam OCC_W = 3;
  localparam WORD_IDX_W = 3;
  localparam HALF_W = 16;
  localparam [31:0] CRC_INIT = 32'hFFFF_FFFF;

  `include "tk_secded_width.vh"

  // Hold words 1 to 6 of a message as SEC-DED code words, 32 data bits each
  localparam REC_WORDS = 6;
  localparam DATA_W = 32;
  localparam CODE_W = DATA_W + tk_secded_chk_w(DATA_W);
  localparam REC_W = REC_WORDS * CODE_W;

  wire [HALF_W-1:0] fired_field;
  wire [HALF_W-1:0] passed_field;
  wire [HALF_W-1:0] neural_field;

  // Widen the engine and neural bits to their 16-bit fields
  generate
    if (N_ENG < HALF_W) begin : g_engine_pad
      assign fired_field  = {{(HALF_W - N_ENG) {1'b0}}, fired_i};
      assign passed_field = {{(HALF_W - N_ENG) {1'b0}}, passed_i};
    end else begin : g_engine_full
      assign fired_field  = fired_i;
      assign passed_field = passed_i;
    end
    if (N_OUT < HALF_W) begin : g_neural_pad
      assign neural_field = {{(HALF_W - N_OUT) {1'b0}}, neural_i};
    end else begin : g_neural_full
      assign neural_field = neural_i;
    end
  endgenerate

  // Track queue pointers and occupancy
  wire [PTR_W-1:0] wr_ptr;
  wire [PTR_W-1:0] rd_ptr;
  wire [OCC_W-1:0] occupancy;
  wire message_done;
  wire enqueue;
  wire queue_mismatch;

  assign enqueue = acc_stb_i && ((occupancy != SLOTS[OCC_W-1:0]) || message_done);

  tk_tmr_reg #(
      .WIDTH(2 * PTR_W + OCC_W)
  ) u_queue_ptrs (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        wr_ptr + {{(PTR_W - 1) {1'b0}}, enqueue},
        rd_ptr + {{(PTR_W - 1) {1'b0}}, message_done},
        occupancy + {{(OCC_W - 1) {1'b0}}, enqueue} - {{(OCC_W - 1) {1'b0}}, message_done}
      }),
      .q_o({wr_ptr, rd_ptr, occupancy}),
      .mismatch_o(queue_mismatch)
  );

  // The slot frees in the cycle of the TLAST handshake, so room looks at this cycle's handshake
  wire [OCC_W-1:0] occupancy_next;

  assign occupancy_next = occupancy + {{(OCC_W - 1) {1'b0}}, acc_stb_i} - {{(OCC_W - 1) {1'b0}}, message_done};
  assign msg_room_o = occupancy_next < SLOTS[OCC_W-1:0];

  // Code the words of the accepted event
  wire [DATA_W*REC_WORDS-1:0] record_data;
  wire [REC_W-1:0] record_code;

  assign record_data = {
    {{(DATA_W - `TK_MODE_W - `TK_LAT_W) {1'b0}}, mode_i, latency_i},
    {summary_i, neural_field},
    {passed_field, fired_field},
    time_tag_i[31:0],
    {{(2 * DATA_W - `TK_TAG_W) {1'b0}}, time_tag_i[`TK_TAG_W-1:32]},
    event_number_i
  };

  genvar w;

  generate
    for (w = 0; w < REC_WORDS; w = w + 1) begin : g_encode
      tk_secded_enc #(
          .DATA_W(DATA_W)
      ) u_enc (
          .data_i(record_data[w*DATA_W+:DATA_W]),
          .code_o(record_code[w*CODE_W+:CODE_W])
      );
    end
  endgenerate

  // Hold the message slots
  reg [REC_W-1:0] slot_reg[0:SLOTS-1];
  integer slot;

  always @(posedge clk) begin
    if (!rst_n) begin
      for (slot = 0; slot < SLOTS; slot = slot + 1) begin
        slot_reg[slot] <= {REC_W{1'b0}};
      end
    end else if (enqueue) begin
      slot_reg[wr_ptr] <= record_code;
    end
  end

  // Sequencer state: the output register and the message progress survive a local reset
  wire out_valid;
  wire out_last;
  wire out_complete;
  wire in_progress;
  wire retry;
  wire [WORD_IDX_W-1:0] word_index;
  wire [31:0] out_data_reg;
  wire [31:0] crc_reg;
  wire fold_pending_reg;
  wire [31:0] crc_sent;
  wire progress_mismatch;
  wire index_mismatch;

  wire handshake;
  wire out_free;
  wire head_ready;
  wire abort_due;
  wire load_word;
  wire load_abort;
  wire load_crc;
  wire sequence_legal;

  assign handshake = out_valid && m_axis_tready;
  assign out_free = !out_valid || m_axis_tready;
  assign message_done = handshake && out_last && out_complete;

  // A complete message at the output register still holds its slot until its handshake
  assign head_ready = (occupancy != {OCC_W{1'b0}}) && !(out_valid && out_last && out_complete);

  // Between messages the word index is zero. The sequencer holds in any other
  // state, so the unit stops beating and its local reset restarts the index.
  assign sequence_legal = in_progress || (word_index == {WORD_IDX_W{1'b0}});

  // After a local reset the word index restarts, so progress without an index marks a cut message
  assign abort_due = in_progress && (word_index == {WORD_IDX_W{1'b0}});
  assign load_abort = !local_rst_i && out_free && abort_due;
  assign load_word = !local_rst_i && sequence_legal && out_free && !abort_due && head_ready;
  assign load_crc = load_word && (word_index == `TK_MSG_W_CRC);

  // Select the next stored word of the head message and correct it
  wire [REC_W-1:0] head_record;
  reg [CODE_W-1:0] head_code;
  wire [DATA_W-1:0] head_data;
  wire head_single;
  wire head_double;
  reg [31:0] message_word;

  assign head_record = slot_reg[rd_ptr];

  always @(*) begin
    case (word_index)
      `TK_MSG_W_EVENT: head_code = head_record[0*CODE_W+:CODE_W];
      `TK_MSG_W_TIME_HI: head_code = head_record[1*CODE_W+:CODE_W];
      `TK_MSG_W_TIME_LO: head_code = head_record[2*CODE_W+:CODE_W];
      `TK_MSG_W_ENGINES: head_code = head_record[3*CODE_W+:CODE_W];
      `TK_MSG_W_NEURAL: head_code = head_record[4*CODE_W+:CODE_W];
      `TK_MSG_W_CONFIG: head_code = head_record[5*CODE_W+:CODE_W];
      default: head_code = {CODE_W{1'b0}};
    endcase
  end

  tk_secded_dec #(
      .DATA_W(DATA_W)
  ) u_dec (
      .code_i      (head_code),
      .data_o      (head_data),
      .single_err_o(head_single),
      .double_err_o(head_double)
  );

  // Remember an uncorrectable word of the message up to its CONFIG word. Triplicated, because
  // an upset would flag a good message.
  wire uncorr_seen;
  wire uncorr_mismatch;
  wire uncorr_flag = uncorr_seen || head_double;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_uncorr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (load_word),
      .d_i       ((word_index != `TK_MSG_W_HEADER) && uncorr_flag),
      .q_o       (uncorr_seen),
      .mismatch_o(uncorr_mismatch)
  );

  always @(*) begin
    case (word_index)
      `TK_MSG_W_HEADER: begin
        message_word = 32'h0000_0000;
        message_word[`TK_MSG_HDR_MARK_LSB+:8] = `TK_MSG_MARK;
        message_word[`TK_MSG_HDR_VERSION_LSB+:4] = `TK_MSG_VERSION;
        message_word[`TK_MSG_HDR_WORDS_LSB+:8] = `TK_MSG_WORDS;
        message_word[`TK_MSG_HDR_RETRY] = retry;
      end
      `TK_MSG_W_TIME_HI: message_word = {16'h0000, head_data[15:0]};
      `TK_MSG_W_CONFIG: begin
        message_word = 32'h0000_0000;
        message_word[`TK_LAT_W+`TK_MODE_W-1:0] = head_data[`TK_LAT_W+`TK_MODE_W-1:0];
        message_word[`TK_MSG_CFG_UNCORR] = uncorr_flag;
      end
      default: message_word = head_data;
    endcase
  end

  // Fold each word into the CRC in the cycle after it enters the output
  // register, so the CRC starts from a flop and not from the word select.
  // The CRC word is loaded one cycle after the last data word at the
  // earliest, so it and the abort word take the fold that is still pending.
  wire [31:0] crc_folded;

  tk_crc32 u_crc (
      .crc_i (crc_reg),
      .data_i(out_data_reg),
      .crc_o (crc_folded)
  );

  assign crc_sent = fold_pending_reg ? crc_folded : crc_reg;

  // The pending fold arrives last, so it passes a single select into the
  // output register. The abort word is the raw CRC of the words sent, the
  // inverse of a check word.
  wire load_check = load_abort || load_crc;
  wire load_header = load_word && (word_index == `TK_MSG_W_HEADER);
  wire [31:0] check_word = crc_sent ^ {32{!load_abort}};

  // Triplicate the output word, because an upset would send a wrong word
  wire data_mismatch;

  tk_tmr_reg #(
      .WIDTH(32)
  ) u_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (load_check || load_word),
      .d_i       (load_check ? check_word : message_word),
      .q_o       (out_data_reg),
      .mismatch_o(data_mismatch)
  );

  // Triplicate the running CRC with its pending fold, because an upset would spoil the CRC word
  // of one message. Restart it at every header, check word and abort word.
  wire crc_mismatch;

  tk_tmr_reg #(
      .WIDTH      (33),
      .RESET_VALUE({1'b0, CRC_INIT})
  ) u_crc_run (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({load_word && !load_crc, (load_check || load_header) ? CRC_INIT : crc_sent}),
      .q_o       ({fold_pending_reg, crc_reg}),
      .mismatch_o(crc_mismatch)
  );

  // Triplicate the output register flags and the progress
  reg out_valid_next;
  reg out_last_next;
  reg out_complete_next;
  reg in_progress_next;
  reg retry_next;

  always @(*) begin
    out_valid_next = out_valid && !m_axis_tready;
    out_last_next = out_last;
    out_complete_next = out_complete;
    in_progress_next = in_progress;
    retry_next = retry;
    if (load_abort) begin
      out_valid_next = 1'b1;
      out_last_next = 1'b1;
      out_complete_next = 1'b0;
      in_progress_next = 1'b0;
      retry_next = 1'b1;
    end else if (load_word) begin
      out_valid_next = 1'b1;
      out_last_next = load_crc;
      out_complete_next = load_crc;
      in_progress_next = !load_crc;
    end
    if (message_done) begin
      retry_next = 1'b0;
    end
  end

  tk_tmr_reg #(
      .WIDTH(5)
  ) u_progress (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({out_valid_next, out_last_next, out_complete_next, in_progress_next, retry_next}),
      .q_o       ({out_valid, out_last, out_complete, in_progress, retry}),
      .mismatch_o(progress_mismatch)
  );

  // The word index is sequencer state, cleared by the local reset
  wire [WORD_IDX_W-1:0] word_index_next;

  assign word_index_next = local_rst_i ? {WORD_IDX_W{1'b0}} : load_word ? word_index + 1'b1 : word_index;

  tk_tmr_reg #(
      .WIDTH(WORD_IDX_W)
  ) u_sequencer (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (word_index_next),
      .q_o       (word_index),
      .mismatch_o(index_mismatch)
  );

  // Beat while the sequencer state is legal. Sending, holding a word while
  // TREADY is low and waiting for a message are all legal, so it beats every cycle.
  wire beat;
  wire beat_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (sequence_legal && (out_last || !out_complete)),
      .q_o       (beat),
      .mismatch_o(beat_mismatch)
  );

  assign heartbeat_o = beat;

  assign m_axis_tvalid = out_valid;
  assign m_axis_tdata = out_data_reg;
  assign m_axis_tlast = out_last;

  // Count a corrected word at each load, so a resent word counts again
  assign queue_corrected_o = load_word && head_single;

  assign tmr_mismatch_o = queue_mismatch | progress_mismatch | index_mismatch | beat_mismatch |
      uncorr_mismatch | data_mismatch | crc_mismatch;

endmodule
