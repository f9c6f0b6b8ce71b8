// Shadow init and commit sequence

`include "tk_defs.vh"

module tk_cfg_commit #(
    parameter N_TILES  = `TK_N_TILES,
    parameter N_TOWERS = `TK_N_TOWERS,
    parameter N_CORES  = `TK_N_CORES,
    parameter N_OUT    = `TK_N_OUT,
    parameter N_ENG    = `TK_N_ENG
) (
    input clk,
    input rst_n,

    input host_req_i,
    input mask_request_i,
    input safe_request_i,
    input window_busy_i,
    input events_in_flight_i,
    input [`TK_TIMEBASE_W-1:0] timebase_i,

    output                       sh_en_o,
    output                       sh_we_o,
    output [`TK_CFG_INDEX_W-1:0] sh_index_o,
    output [               31:0] sh_wdata_o,
    input                        sh_rd_valid_i,
    input  [               31:0] sh_rd_data_i,
    input                        sh_rd_double_i,

    output                       load_o,
    output [`TK_CFG_INDEX_W-1:0] load_index_o,
    output [               31:0] load_data_o,
    output                       load_keep_o,

    output                       rb_own_o,
    output [`TK_CFG_INDEX_W-1:0] rb_index_o,
    input  [               31:0] rb_word_i,

    output commit_inhibit_o,
    output flush_o,
    output restart_o,
    output mask_apply_o,
    output init_busy_o,
    output shadow_hold_o,
    output commit_busy_o,
    output safe_mode_o,
    output refused_o,
    output [`TK_CFG_INDEX_W-1:0] refused_index_o,
    output [31:0] commit_time_o,
    output [31:0] cfg_crc_o,
    output [`TK_SMALL_CNT_W-1:0] host_count_o,
    output [`TK_SMALL_CNT_W-1:0] mask_count_o,
    output step_ok_o,
    output mismatch_o
);

  localparam IW = `TK_CFG_INDEX_W;
  localparam CW = `TK_SMALL_CNT_W;
  localparam TW = `TK_TIMEBASE_W;

  // States
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_INIT = 3'd0;
  localparam [STATE_W-1:0] ST_IDLE = 3'd1;
  localparam [STATE_W-1:0] ST_CHECK = 3'd2;
  localparam [STATE_W-1:0] ST_INHIBIT = 3'd3;
  localparam [STATE_W-1:0] ST_DRAIN = 3'd4;
  localparam [STATE_W-1:0] ST_COPY = 3'd5;
  localparam [STATE_W-1:0] ST_FLUSH = 3'd6;
  localparam [STATE_W-1:0] ST_SETTLE = 3'd7;

  // Step counts; a word issued at step m is decoded at m + 3, judged by the
  // check at m + 4, loaded at m + 4, selected for read-back at m + 5 and
  // folded into the CRC at m + 6
  localparam [IW-1:0] WORDS = `TK_CFG_WORDS;
  localparam [IW-1:0] LAST_WORD = `TK_CFG_WORDS - 1;
  localparam [IW-1:0] DECODE_DELAY = 3;
  localparam [IW-1:0] READBACK_DELAY = 5;
  localparam [IW-1:0] CRC_DELAY = 6;
  localparam [IW-1:0] CHECK_LAST = `TK_CFG_WORDS + 4;
  localparam [IW-1:0] REFUSE_LAST = `TK_CFG_WORDS + 5;
  localparam [IW-1:0] COPY_LAST = `TK_CFG_WORDS + 5;
  localparam [IW-1:0] INIT_LAST = `TK_CFG_WORDS + 6;
  localparam [IW-1:0] INHIBIT_LAST = 1;
  localparam [IW-1:0] SETTLE_LAST = `TK_SETTLE - 1;

  // Sequence state, triplicated
  wire [STATE_W-1:0] state_q;
  reg  [STATE_W-1:0] state_d;
  wire [     IW-1:0] step_q;
  reg  [     IW-1:0] step_d;
  wire host_pending_q, mask_pending_q, safe_pending_q;
  reg host_pending_d, mask_pending_d, safe_pending_d;
  wire seq_host_q, seq_mask_q, seq_safe_q;
  reg seq_host_d, seq_mask_d, seq_safe_d;
  wire check_fail_q;
  reg check_fail_d;
  wire [IW-1:0] fail_index_q;
  reg [IW-1:0] fail_index_d;
  wire safe_mode_q, refused_q;
  reg safe_mode_d, refused_d;
  wire [IW-1:0] refused_index_q;
  reg  [IW-1:0] refused_index_d;
  wire [  31:0] commit_time_q;
  reg  [  31:0] commit_time_d;
  wire [  31:0] cfg_crc_q;
  reg  [  31:0] cfg_crc_d;
  wire [CW-1:0] host_count_q, mask_count_q;
  reg [CW-1:0] host_count_d, mask_count_d;
  wire [TW-1:0] elapsed_high_q;

  localparam CTRL_W = STATE_W + IW + 6;
  localparam CHECK_W = 1 + IW;
  localparam RESULT_W = 2 + IW;
  localparam STAT_W = 64 + 2 * CW;

  // Triplet mismatch flags, also watched by the bound checker
  wire unused_mismatch_control;
  wire unused_mismatch_check_state;
  wire unused_mismatch_result;
  wire unused_mismatch_status;
  wire unused_mismatch_elapsed_high;
  wire mismatch_decode_index;
  wire mismatch_load;

  tk_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE({ST_INIT, {IW{1'b0}}, 6'd0})
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        state_d,
        step_d,
        host_pending_d,
        mask_pending_d,
        safe_pending_d,
        seq_host_d,
        seq_mask_d,
        seq_safe_d
      }),
      .q_o({
        state_q,
        step_q,
        host_pending_q,
        mask_pending_q,
        safe_pending_q,
        seq_host_q,
        seq_mask_q,
        seq_safe_q
      }),
      .mismatch_o(unused_mismatch_control)
  );

  tk_tmr_reg #(
      .WIDTH(CHECK_W)
  ) u_check_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({check_fail_d, fail_index_d}),
      .q_o       ({check_fail_q, fail_index_q}),
      .mismatch_o(unused_mismatch_check_state)
  );

  tk_tmr_reg #(
      .WIDTH(RESULT_W)
  ) u_result (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({safe_mode_d, refused_d, refused_index_d}),
      .q_o       ({safe_mode_q, refused_q, refused_index_q}),
      .mismatch_o(unused_mismatch_result)
  );

  tk_tmr_reg #(
      .WIDTH(STAT_W)
  ) u_status (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({commit_time_d, cfg_crc_d, host_count_d, mask_count_d}),
      .q_o       ({commit_time_q, cfg_crc_q, host_count_q, mask_count_q}),
      .mismatch_o(unused_mismatch_status)
  );

  // Extend the time base by counting its wraps
  wire timebase_wrap = (timebase_i == {TW{1'b1}});
  wire [TW-1:0] elapsed_high_plus_one = elapsed_high_q + 1'b1;

  tk_tmr_reg #(
      .WIDTH(TW)
  ) u_elapsed_high (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (timebase_wrap ? elapsed_high_plus_one : elapsed_high_q),
      .q_o       (elapsed_high_q),
      .mismatch_o(unused_mismatch_elapsed_high)
  );

  // Word positions along the pipeline
  wire          in_words = (step_q < WORDS);
  wire          decode_step = (step_q >= DECODE_DELAY) && (step_q <= LAST_WORD + DECODE_DELAY);
  wire          crc_step = (step_q >= CRC_DELAY) && (step_q <= LAST_WORD + CRC_DELAY);

  wire [  31:0] issue_default;
  wire [  31:0] issue_mask;
  wire          issue_mapped;
  wire [  31:0] decode_default;
  wire [  31:0] decode_mask;
  wire          decode_mapped;

  // Register the decoded word's index one step ahead, so the tables start from a
  // voter. It is triplicated with the load below, because an upset in either
  // would load a wrong word that the read-back CRC then takes as right.
  wire [IW-1:0] decode_index;

  tk_tmr_reg #(
      .WIDTH(IW)
  ) u_decode_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (step_q - (DECODE_DELAY - 1'b1)),
      .q_o       (decode_index),
      .mismatch_o(mismatch_decode_index)
  );

  tk_cfg_defaults #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_issue_table (
      .index_i  (step_q),
      .default_o(issue_default),
      .mask_o   (issue_mask),
      .mapped_o (issue_mapped)
  );

  tk_cfg_defaults #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_decode_table (
      .index_i  (decode_index),
      .default_o(decode_default),
      .mask_o   (decode_mask),
      .mapped_o (decode_mapped)
  );

  // State decode
  wire st_init = (state_q == ST_INIT);
  wire st_idle = (state_q == ST_IDLE);
  wire st_check = (state_q == ST_CHECK);
  wire st_copy = (state_q == ST_COPY);
  wire st_flush = (state_q == ST_FLUSH);
  wire word_copy = st_copy & (seq_host_q | seq_safe_q);

  // Range check of the decoded word, judged one step later
  wire check_valid = st_check & decode_step & sh_rd_valid_i;
  wire check_bad;
  wire [IW-1:0] check_index;
  wire mismatch_check;

  tk_cfg_check #(
      .N_TILES (N_TILES),
      .N_TOWERS(N_TOWERS),
      .N_CORES (N_CORES),
      .N_OUT   (N_OUT),
      .N_ENG   (N_ENG)
  ) u_check (
      .clk           (clk),
      .rst_n         (rst_n),
      .valid_i       (check_valid),
      .index_i       (decode_index),
      .data_i        (sh_rd_data_i),
      .double_i      (sh_rd_double_i),
      .result_bad_o  (check_bad),
      .result_index_o(check_index),
      .mismatch_o    (mismatch_check)
  );

  // Shadow port: init writes, check and copy reads
  assign sh_en_o = in_words & (st_init | (st_check & issue_mapped) |
                               (st_copy & seq_host_q & issue_mapped));
  assign sh_we_o = st_init;
  assign sh_index_o = step_q;
  assign sh_wdata_o = issue_default;

  // CRC of the words read back from the active set, triplicated with its
  // read-back index, because an upset in either during a copy stores a wrong
  // CFG_CRC and the sweep then forces a safe load
  wire [31:0] crc_q;
  wire [31:0] crc_step_value;
  wire [IW-1:0] rb_index_d;
  wire unused_mismatch_crc;
  wire unused_mismatch_rb_index;

  tk_cfg_crc u_crc (
      .crc_i (crc_q),
      .data_i(rb_word_i),
      .crc_o (crc_step_value)
  );

  tk_tmr_reg #(
      .WIDTH      (32),
      .RESET_VALUE(32'hFFFF_FFFF)
  ) u_copy_crc (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    ((step_q == 0) | crc_step),
      .d_i       ((step_q == 0) ? 32'hFFFF_FFFF : crc_step_value),
      .q_o       (crc_q),
      .mismatch_o(unused_mismatch_crc)
  );

  assign rb_own_o = st_init | word_copy;

  // Register the read-back index one step ahead, so the wide multiplexer starts from a flop
  assign rb_index_d = (step_q >= READBACK_DELAY - 1 && step_q <= LAST_WORD + READBACK_DELAY - 1) ?
      step_q - (READBACK_DELAY - 1'b1) : {IW{1'b0}};

  tk_tmr_reg #(
      .WIDTH(IW)
  ) u_rb_index (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (rb_index_d),
      .q_o       (rb_index_o),
      .mismatch_o(unused_mismatch_rb_index)
  );

  // Load the active set one word a cycle
  localparam LOAD_W = 2 + IW + 32;

  wire load_d = word_copy & decode_step & (seq_safe_q ? decode_mapped :
                                           (sh_rd_valid_i & ~sh_rd_double_i));
  wire [31:0] load_data_d = seq_safe_q ? decode_default : (sh_rd_data_i & decode_mask);

  tk_tmr_reg #(
      .WIDTH(LOAD_W)
  ) u_load (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({load_d, seq_safe_q, decode_index, load_data_d}),
      .q_o       ({load_o, load_keep_o, load_index_o, load_data_o}),
      .mismatch_o(mismatch_load)
  );

  // Sequence control
  wire drained = ~window_busy_i & ~events_in_flight_i;

  always @(*) begin
    state_d = state_q;
    step_d = step_q + 1'b1;
    host_pending_d = host_pending_q | host_req_i;
    // The monitor holds its request until the mask is applied, so follow the level
    // rather than latch it, or an applied request would start an empty sequence.
    mask_pending_d = mask_request_i;
    safe_pending_d = safe_pending_q | safe_request_i;
    seq_host_d = seq_host_q;
    seq_mask_d = seq_mask_q;
    seq_safe_d = seq_safe_q;
    check_fail_d = check_fail_q;
    fail_index_d = fail_index_q;
    safe_mode_d = safe_mode_q;
    refused_d = refused_q;
    refused_index_d = refused_index_q;
    commit_time_d = commit_time_q;
    cfg_crc_d = cfg_crc_q;
    host_count_d = host_count_q;
    mask_count_d = mask_count_q;

    case (state_q)
      ST_INIT: begin
        if (step_q == INIT_LAST) begin
          state_d   = ST_IDLE;
          step_d    = 0;
          cfg_crc_d = ~crc_q;
        end
      end

      // Pick the next sequence, safe load first
      ST_IDLE: begin
        step_d = 0;
        if (safe_pending_q) begin
          state_d = ST_INHIBIT;
          seq_safe_d = 1'b1;
          seq_host_d = 1'b0;
          seq_mask_d = mask_pending_q;
          safe_pending_d = safe_request_i;
          mask_pending_d = mask_request_i;
        end else if (host_pending_q) begin
          state_d = ST_CHECK;
          seq_safe_d = 1'b0;
          seq_host_d = 1'b1;
          seq_mask_d = mask_pending_q;
          host_pending_d = host_req_i;
          mask_pending_d = mask_request_i;
          check_fail_d = 1'b0;
          fail_index_d = {IW{1'b0}};
        end else if (mask_pending_q) begin
          state_d = ST_INHIBIT;
          seq_safe_d = 1'b0;
          seq_host_d = 1'b0;
          seq_mask_d = 1'b1;
          mask_pending_d = mask_request_i;
        end
      end

      // Keep the first refused word
      ST_CHECK: begin
        if (check_bad && !check_fail_q) begin
          check_fail_d = 1'b1;
          fail_index_d = check_index;
        end
        if (step_q == CHECK_LAST) begin
          if (check_fail_q) begin
            refused_d = 1'b1;
            refused_index_d = fail_index_q;
            if (seq_mask_q) begin
              state_d = ST_INHIBIT;
              step_d  = 0;
            end
          end else begin
            refused_d = 1'b0;
            state_d = ST_INHIBIT;
            step_d = 0;
          end
        end

        // End a refused sequence one cycle after its check, hold included
        if (step_q == REFUSE_LAST) begin
          state_d = ST_IDLE;
          step_d = 0;
          seq_host_d = 1'b0;
        end
      end

      ST_INHIBIT: begin
        // Drop the host part of a refused sequence that a mask request joined,
        // one cycle into its inhibit, so its shadow hold ends as a lone refusal's
        if (check_fail_q) seq_host_d = 1'b0;
        if (step_q == INHIBIT_LAST) begin
          state_d = ST_DRAIN;
          step_d  = 0;
        end
      end

      ST_DRAIN: begin
        step_d = 0;
        if (drained) state_d = ST_COPY;
      end

      ST_COPY: begin
        if (step_q == 0) begin
          if (seq_safe_q) safe_mode_d = 1'b1;
          else if (seq_host_q) safe_mode_d = 1'b0;
          if (seq_host_q) host_count_d = host_count_q + 1'b1;
          if (seq_mask_q) mask_count_d = mask_count_q + 1'b1;
        end
        if (!(seq_host_q || seq_safe_q) || step_q == COPY_LAST) begin
          state_d = ST_FLUSH;
          step_d  = 0;
        end
      end

      ST_FLUSH: begin
        state_d = ST_SETTLE;
        step_d = 0;
        commit_time_d = {elapsed_high_q, timebase_i};
        if (seq_host_q || seq_safe_q) cfg_crc_d = ~crc_q;
      end

      default: begin
        if (step_q == SETTLE_LAST) begin
          state_d = ST_IDLE;
          step_d = 0;
          seq_host_d = 1'b0;
          seq_mask_d = 1'b0;
          seq_safe_d = 1'b0;
        end
      end
    endcase
  end

  // Outputs
  assign commit_inhibit_o = ~(st_init | st_idle | st_check);
  assign flush_o = st_flush;
  assign restart_o = st_flush & (seq_host_q | seq_safe_q);
  assign mask_apply_o = st_copy & seq_mask_q & (step_q == 0);
  assign init_busy_o = st_init;
  assign shadow_hold_o = host_pending_q | (seq_host_q & (st_check | (state_q == ST_INHIBIT) |
                                                         (state_q == ST_DRAIN) | st_copy));
  assign commit_busy_o = host_pending_q | mask_pending_q | safe_pending_q | ~(st_init | st_idle);
  assign safe_mode_o = safe_mode_q;
  assign refused_o = refused_q;
  assign refused_index_o = refused_index_q;
  assign commit_time_o = commit_time_q;
  assign cfg_crc_o = cfg_crc_q;
  assign host_count_o = host_count_q;
  assign mask_count_o = mask_count_q;

  // A step past the last of its state means the sequence has stopped moving
  reg step_ok;

  always @(*) begin
    case (state_q)
      ST_INIT: step_ok = (step_q <= INIT_LAST);
      ST_CHECK: step_ok = (step_q <= REFUSE_LAST);
      ST_INHIBIT: step_ok = (step_q <= INHIBIT_LAST);
      ST_COPY: step_ok = (step_q <= COPY_LAST);
      ST_SETTLE: step_ok = (step_q <= SETTLE_LAST);
      default: step_ok = (step_q == 0);
    endcase
  end

  assign step_ok_o = step_ok;

  assign mismatch_o = unused_mismatch_control | unused_mismatch_check_state |
      unused_mismatch_result | unused_mismatch_status | unused_mismatch_elapsed_high |
      unused_mismatch_crc | unused_mismatch_rb_index | mismatch_decode_index | mismatch_load |
      mismatch_check;

  wire unused_ok = &{1'b0, issue_mask};

endmodule
