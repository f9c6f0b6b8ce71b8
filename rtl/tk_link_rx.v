// Front-end link receiver

`include "tk_defs.vh"

module tk_link_rx (
    input                       clk,
    input                       rst_n,
    input                       local_rst_i,
    input                       settle_i,
    input  [               7:0] link_data_i,
    output                      frame_stb_o,
    output                      tower_known_o,
    output [               7:0] tkr_x_o,
    output [               7:0] tkr_y_o,
    output [               7:0] cal_lo_o,
    output [               7:0] cal_hi_o,
    output [`TK_FE_FLAGS_W-1:0] fe_flags_o,
    output                      locked_o,
    output [`TK_LINK_CNT_W-1:0] crc_errors_o,
    output [`TK_LINK_CNT_W-1:0] sync_errors_o,
    output [`TK_LINK_CNT_W-1:0] seq_errors_o,
    output [`TK_LINK_CNT_W-1:0] lock_losses_o,
    output                      heartbeat_o,
    output                      tmr_mismatch_o
);

  localparam FRAME_W = 8 * `TK_FRAME_LEN;
  localparam SLOT_W = 3;
  localparam SLOT_LAST = `TK_FRAME_LEN - 1;
  localparam SEQ_W = `TK_SEQ_W;
  localparam FLAGS_W = `TK_FE_FLAGS_W;
  localparam CNT_W = `TK_LINK_CNT_W;
  localparam BAD_W = 2;
  localparam BAD_LAST = `TK_LOCK_BAD - 1;
  localparam CRC_BYTES = `TK_BYTE_CRC - `TK_BYTE_SEQ;

  // Byte positions in the window, the sync byte being the oldest
  localparam SYNC_MSB = FRAME_W - 1 - 8 * `TK_BYTE_SYNC;
  localparam SEQ_MSB = FRAME_W - 1 - 8 * `TK_BYTE_SEQ;
  localparam FLAGS_MSB = SEQ_MSB - SEQ_W;
  localparam TKR_X_MSB = FRAME_W - 1 - 8 * `TK_BYTE_TKR_X;
  localparam TKR_Y_MSB = FRAME_W - 1 - 8 * `TK_BYTE_TKR_Y;
  localparam CAL_LO_MSB = FRAME_W - 1 - 8 * `TK_BYTE_CAL_LO;
  localparam CAL_HI_MSB = FRAME_W - 1 - 8 * `TK_BYTE_CAL_HI;
  localparam CRC_MSB = FRAME_W - 1 - 8 * `TK_BYTE_CRC;
  localparam CRC_SPAN_LSB = CRC_MSB + 1;

  wire clear = ~rst_n | local_rst_i;

  // Byte-slot counter, triplicated because every receiver must stay in step with the others
  // for the group heartbeat. The voted value keeps the register name.
  wire [SLOT_W-1:0] slot_reg;
  wire [SLOT_W-1:0] slot_next = local_rst_i ? {SLOT_W{1'b0}} : slot_reg + 1'b1;
  wire slot_mismatch;

  tk_tmr_reg #(
      .WIDTH(SLOT_W)
  ) u_slot (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (slot_next),
      .q_o       (slot_reg),
      .mismatch_o(slot_mismatch)
  );

  // Beat once per frame period
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (clear) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (slot_reg == SLOT_LAST[SLOT_W-1:0]);
    end
  end

  // Eight-byte window over the link
  reg [FRAME_W-1:0] window_reg;

  always @(posedge clk) begin
    if (clear) begin
      window_reg <= {FRAME_W{1'b0}};
    end else begin
      window_reg <= {window_reg[FRAME_W-9:0], link_data_i};
    end
  end

  // Check the frame that ends in the window
  wire [7:0] crc_calc;

  tk_crc8 #(
      .N_BYTES(CRC_BYTES)
  ) u_crc8 (
      .data_i(window_reg[SEQ_MSB:CRC_SPAN_LSB]),
      .crc_o (crc_calc)
  );

  wire window_sync_ok = (window_reg[SYNC_MSB-:8] == `TK_SYNC_BYTE);
  wire window_crc_ok = (window_reg[CRC_MSB-:8] == crc_calc);

  // Register the check result with the frame fields, triplicated because nothing checks
  // the fields again after the CRC. The voted values keep the register names.
  localparam EVAL_W = 2 + SEQ_W + FLAGS_W + 4 * 8;

  wire eval_sync_ok_reg;
  wire eval_crc_ok_reg;
  wire [SEQ_W-1:0] eval_seq_reg;
  wire [FLAGS_W-1:0] eval_flags_reg;
  wire [7:0] eval_tkr_x_reg;
  wire [7:0] eval_tkr_y_reg;
  wire [7:0] eval_cal_lo_reg;
  wire [7:0] eval_cal_hi_reg;

  wire [EVAL_W-1:0] eval_fields = {
    window_sync_ok,
    window_crc_ok,
    window_reg[SEQ_MSB-:SEQ_W],
    window_reg[FLAGS_MSB-:FLAGS_W],
    window_reg[TKR_X_MSB-:8],
    window_reg[TKR_Y_MSB-:8],
    window_reg[CAL_LO_MSB-:8],
    window_reg[CAL_HI_MSB-:8]
  };
  wire eval_mismatch;

  tk_tmr_reg #(
      .WIDTH(EVAL_W)
  ) u_eval (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i(local_rst_i ? {EVAL_W{1'b0}} : eval_fields),
      .q_o({
        eval_sync_ok_reg,
        eval_crc_ok_reg,
        eval_seq_reg,
        eval_flags_reg,
        eval_tkr_x_reg,
        eval_tkr_y_reg,
        eval_cal_lo_reg,
        eval_cal_hi_reg
      }),
      .mismatch_o(eval_mismatch)
  );

  wire eval_good = eval_sync_ok_reg & eval_crc_ok_reg;

  // Lock state
  reg [`TK_FRAME_LEN-1:0] hist_good_reg;
  reg [`TK_FRAME_LEN*SEQ_W-1:0] hist_seq_reg;
  wire prev_good = hist_good_reg[`TK_FRAME_LEN-1];
  wire [SEQ_W-1:0] prev_seq = hist_seq_reg[`TK_FRAME_LEN*SEQ_W-1-:SEQ_W];

  // Lock state, triplicated so that one upset neither drops nor moves the lock. The voted
  // values keep the register names.
  localparam LOCK_W = 1 + SLOT_W + SEQ_W + BAD_W;

  wire locked_reg;
  wire [SLOT_W-1:0] lock_slot_reg;
  wire [SEQ_W-1:0] expect_seq_reg;
  wire [BAD_W-1:0] bad_reg;

  wire [SEQ_W-1:0] prev_seq_next = prev_seq + 1'b1;
  wire hunt_lock = ~locked_reg & eval_good & prev_good & (eval_seq_reg == prev_seq_next);
  wire slot_due = locked_reg & (slot_reg == lock_slot_reg);
  wire seq_ok = (eval_seq_reg == expect_seq_reg);
  wire discard = ~eval_good | ~seq_ok;
  wire lock_drop = slot_due & discard & (bad_reg == BAD_LAST[BAD_W-1:0]);
  wire update = hunt_lock | slot_due;
  wire accept = eval_good & (hunt_lock | seq_ok);

  // A frame that passes its CRC carries a trusted sequence number, so it restarts the expected count
  wire [SEQ_W-1:0] seq_base = eval_good ? eval_seq_reg : expect_seq_reg;

  reg locked_next;
  reg [SLOT_W-1:0] lock_slot_next;
  reg [SEQ_W-1:0] expect_seq_next;
  reg [BAD_W-1:0] bad_next;

  always @* begin
    locked_next = locked_reg;
    lock_slot_next = lock_slot_reg;
    expect_seq_next = expect_seq_reg;
    bad_next = bad_reg;
    if (local_rst_i) begin
      locked_next = 1'b0;
      lock_slot_next = {SLOT_W{1'b0}};
      expect_seq_next = {SEQ_W{1'b0}};
      bad_next = {BAD_W{1'b0}};
    end else if (hunt_lock) begin
      locked_next = 1'b1;
      lock_slot_next = slot_reg;
      expect_seq_next = eval_seq_reg + 1'b1;
      bad_next = {BAD_W{1'b0}};
    end else if (slot_due) begin
      expect_seq_next = seq_base + 1'b1;
      if (lock_drop) begin
        locked_next = 1'b0;
        bad_next = {BAD_W{1'b0}};
      end else if (discard) begin
        bad_next = bad_reg + 1'b1;
      end else begin
        bad_next = {BAD_W{1'b0}};
      end
    end
  end

  wire lock_mismatch;

  tk_tmr_reg #(
      .WIDTH(LOCK_W)
  ) u_lock (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({locked_next, lock_slot_next, expect_seq_next, bad_next}),
      .q_o       ({locked_reg, lock_slot_reg, expect_seq_reg, bad_reg}),
      .mismatch_o(lock_mismatch)
  );

  // Keep every alignment's previous frame for the hunt, and start a new hunt after a loss of lock
  always @(posedge clk) begin
    if (clear | lock_drop) begin
      hist_good_reg <= {`TK_FRAME_LEN{1'b0}};
      hist_seq_reg  <= {`TK_FRAME_LEN * SEQ_W{1'b0}};
    end else begin
      hist_good_reg <= {hist_good_reg[`TK_FRAME_LEN-2:0], eval_good};
      hist_seq_reg  <= {hist_seq_reg[(`TK_FRAME_LEN-1)*SEQ_W-1:0], eval_seq_reg};
    end
  end

  // Error counters, triplicated because a count keeps an upset until the link group is reset.
  // Each steps from its voted value. The voted values keep the register names.
  wire [CNT_W-1:0] crc_errors_reg;
  wire [CNT_W-1:0] sync_errors_reg;
  wire [CNT_W-1:0] seq_errors_reg;
  wire [CNT_W-1:0] lock_losses_reg;

  wire crc_error = slot_due & eval_sync_ok_reg & ~eval_crc_ok_reg;
  wire sync_error = slot_due & ~eval_sync_ok_reg;
  wire seq_error = slot_due & eval_good & ~seq_ok;

  wire crc_count_mismatch;
  wire sync_count_mismatch;
  wire seq_count_mismatch;
  wire loss_count_mismatch;

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_crc_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (local_rst_i | crc_error),
      .d_i       (local_rst_i ? {CNT_W{1'b0}} : crc_errors_reg + 1'b1),
      .q_o       (crc_errors_reg),
      .mismatch_o(crc_count_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_sync_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (local_rst_i | sync_error),
      .d_i       (local_rst_i ? {CNT_W{1'b0}} : sync_errors_reg + 1'b1),
      .q_o       (sync_errors_reg),
      .mismatch_o(sync_count_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_seq_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (local_rst_i | seq_error),
      .d_i       (local_rst_i ? {CNT_W{1'b0}} : seq_errors_reg + 1'b1),
      .q_o       (seq_errors_reg),
      .mismatch_o(seq_count_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(CNT_W)
  ) u_loss_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (local_rst_i | lock_drop),
      .d_i       (local_rst_i ? {CNT_W{1'b0}} : lock_losses_reg + 1'b1),
      .q_o       (lock_losses_reg),
      .mismatch_o(loss_count_mismatch)
  );

  // Tower state, triplicated because it holds a frame's primitives for the whole frame period
  localparam STATE_W = 1 + 4 * 8 + FLAGS_W;

  reg frame_stb_reg;
  wire tower_known_reg;
  wire [7:0] tkr_x_reg;
  wire [7:0] tkr_y_reg;
  wire [7:0] cal_lo_reg;
  wire [7:0] cal_hi_reg;
  wire [FLAGS_W-1:0] fe_flags_reg;

  wire frame_known = accept & ~eval_flags_reg[`TK_FE_FLAG_ERROR] & ~settle_i;
  wire state_set = tower_known_reg | locked_reg | (|fe_flags_reg);

  // Strobe the clearing by a local reset too, so that every change of the state is strobed
  always @(posedge clk) begin
    if (~rst_n) begin
      frame_stb_reg <= 1'b0;
    end else begin
      frame_stb_reg <= local_rst_i ? state_set : update;
    end
  end

  reg tower_known_next;
  reg [7:0] tkr_x_next;
  reg [7:0] tkr_y_next;
  reg [7:0] cal_lo_next;
  reg [7:0] cal_hi_next;
  reg [FLAGS_W-1:0] fe_flags_next;

  always @* begin
    tower_known_next = tower_known_reg;
    tkr_x_next = tkr_x_reg;
    tkr_y_next = tkr_y_reg;
    cal_lo_next = cal_lo_reg;
    cal_hi_next = cal_hi_reg;
    fe_flags_next = fe_flags_reg;
    if (local_rst_i) begin
      tower_known_next = 1'b0;
      tkr_x_next = 8'h00;
      tkr_y_next = 8'h00;
      cal_lo_next = 8'h00;
      cal_hi_next = 8'h00;
      fe_flags_next = {FLAGS_W{1'b0}};
    end else if (update) begin
      tower_known_next = frame_known;
      tkr_x_next = frame_known ? eval_tkr_x_reg : 8'h00;
      tkr_y_next = frame_known ? eval_tkr_y_reg : 8'h00;
      cal_lo_next = frame_known ? eval_cal_lo_reg : 8'h00;
      cal_hi_next = frame_known ? eval_cal_hi_reg : 8'h00;
      if (accept) begin
        fe_flags_next = eval_flags_reg;
      end
    end
  end

  wire state_mismatch;

  tk_tmr_reg #(
      .WIDTH(STATE_W)
  ) u_state (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({tower_known_next, tkr_x_next, tkr_y_next, cal_lo_next, cal_hi_next, fe_flags_next}),
      .q_o({tower_known_reg, tkr_x_reg, tkr_y_reg, cal_lo_reg, cal_hi_reg, fe_flags_reg}),
      .mismatch_o(state_mismatch)
  );

  // Outputs
  assign frame_stb_o = frame_stb_reg;
  assign tower_known_o = tower_known_reg;
  assign tkr_x_o = tkr_x_reg;
  assign tkr_y_o = tkr_y_reg;
  assign cal_lo_o = cal_lo_reg;
  assign cal_hi_o = cal_hi_reg;
  assign fe_flags_o = fe_flags_reg;
  assign locked_o = locked_reg;
  assign crc_errors_o = crc_errors_reg;
  assign sync_errors_o = sync_errors_reg;
  assign seq_errors_o = seq_errors_reg;
  assign lock_losses_o = lock_losses_reg;
  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = slot_mismatch | lock_mismatch | eval_mismatch | state_mismatch |
      crc_count_mismatch | sync_count_mismatch | seq_count_mismatch | loss_count_mismatch;

endmodule
