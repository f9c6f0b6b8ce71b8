// Shadow set scrubber

`include "tk_defs.vh"

module tk_cfg_scrub #(
    parameter CODE_W = 39
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input init_busy_i,
    input port_busy_i,
    input host_write_i,
    input [`TK_CFG_INDEX_W-1:0] host_index_i,

    output                       sh_en_o,
    output                       sh_we_o,
    output [`TK_CFG_INDEX_W-1:0] sh_index_o,
    output [         CODE_W-1:0] sh_code_o,

    input              rd_single_i,
    input              rd_double_i,
    input [CODE_W-1:0] rd_code_i,

    output result_o,
    output double_o,
    output fault_o,
    output [`TK_SMALL_CNT_W-1:0] corrected_o,
    output [`TK_SMALL_CNT_W-1:0] uncorrectable_o,
    output legal_o,
    output mismatch_o
);

  localparam IW = `TK_CFG_INDEX_W;
  localparam CW = `TK_SMALL_CNT_W;
  localparam [IW-1:0] LAST_WORD = `TK_CFG_WORDS - 1;

  // States
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_READ = 3'd0;
  localparam [STATE_W-1:0] ST_WAIT1 = 3'd1;
  localparam [STATE_W-1:0] ST_WAIT2 = 3'd2;
  localparam [STATE_W-1:0] ST_CHECK = 3'd3;
  localparam [STATE_W-1:0] ST_WRITE = 3'd4;

  localparam CTRL_W = STATE_W + IW + 1;
  localparam REPORT_W = 1 + IW;
  localparam [CTRL_W-1:0] CTRL_RESET = {ST_READ, {IW{1'b0}}, 1'b0};

  // Sequence state, triplicated
  wire [STATE_W-1:0] state_q;
  reg  [STATE_W-1:0] state_d;
  wire [     IW-1:0] index_q;
  reg  [     IW-1:0] index_d;
  wire               stale_q;
  reg                stale_d;
  wire               reported_q;
  reg                reported_d;
  wire [     IW-1:0] reported_index_q;
  reg  [     IW-1:0] reported_index_d;
  wire [     CW-1:0] corrected_q;
  reg  [     CW-1:0] corrected_d;
  wire [     CW-1:0] uncorrectable_q;
  reg  [     CW-1:0] uncorrectable_d;

  // Triplet mismatch flags
  wire               mismatch_control;
  wire               mismatch_report;
  wire               mismatch_counts;
  wire               mismatch_issued;

  tk_tmr_reg #(
      .WIDTH      (CTRL_W),
      .RESET_VALUE(CTRL_RESET)
  ) u_control (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (local_rst_i ? CTRL_RESET : {state_d, index_d, stale_d}),
      .q_o       ({state_q, index_q, stale_q}),
      .mismatch_o(mismatch_control)
  );

  tk_tmr_reg #(
      .WIDTH(REPORT_W)
  ) u_report (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({reported_d, reported_index_d}),
      .q_o       ({reported_q, reported_index_q}),
      .mismatch_o(mismatch_report)
  );

  tk_tmr_reg #(
      .WIDTH(2 * CW)
  ) u_counts (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({uncorrectable_d, corrected_d}),
      .q_o       ({uncorrectable_q, corrected_q}),
      .mismatch_o(mismatch_counts)
  );

  // Track each read to its result. This is kept through a local reset, so a
  // result that arrives after the reset still stays hidden from the host and
  // the commit engine.
  wire [2:0] issued_q;
  wire read_go;

  tk_tmr_reg #(
      .WIDTH(3)
  ) u_issued (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({issued_q[1:0], read_go}),
      .q_o       (issued_q),
      .mismatch_o(mismatch_issued)
  );

  // Corrected word waiting for its write-back. An upset here only puts a
  // correctable word back into the RAM, so the buffer is not triplicated.
  reg [CODE_W-1:0] buffer_reg;

  // State decode
  wire st_read = (state_q == ST_READ);
  wire st_check = (state_q == ST_CHECK);
  wire st_write = (state_q == ST_WRITE);
  wire in_flight = (state_q == ST_WAIT1) | (state_q == ST_WAIT2) | st_check | st_write;

  wire host_hit = host_write_i & (host_index_i == index_q);
  wire stale_now = stale_q | host_hit;
  wire [IW-1:0] index_next = (index_q == LAST_WORD) ? {IW{1'b0}} : index_q + 1'b1;

  // Step the counts
  wire [CW-1:0] corrected_plus_one = corrected_q + 1'b1;
  wire [CW-1:0] uncorrectable_plus_one = uncorrectable_q + 1'b1;

  assign read_go = st_read & ~local_rst_i & ~init_busy_i & ~port_busy_i;
  wire write_go = st_write & ~local_rst_i & ~stale_now & ~port_busy_i;
  wire found_double = st_check & issued_q[2] & ~stale_now & rd_double_i;
  wire found_single = st_check & issued_q[2] & ~stale_now & ~rd_double_i & rd_single_i;

  always @(*) begin
    state_d = state_q;
    index_d = index_q;
    stale_d = in_flight & stale_now;
    reported_d = reported_q;
    reported_index_d = reported_index_q;
    corrected_d = corrected_q;
    uncorrectable_d = uncorrectable_q;

    case (state_q)
      ST_READ: begin
        stale_d = 1'b0;
        if (read_go) state_d = ST_WAIT1;
      end

      ST_WAIT1: state_d = ST_WAIT2;

      ST_WAIT2: state_d = ST_CHECK;

      // Drop a result that a host write has overtaken
      ST_CHECK: begin
        if (found_single) state_d = ST_WRITE;
        else begin
          state_d = ST_READ;
          index_d = index_next;
          stale_d = 1'b0;
        end
        if (found_double) begin
          uncorrectable_d = uncorrectable_plus_one;
          if (!reported_q) begin
            reported_d = 1'b1;
            reported_index_d = index_q;
          end
        end
      end

      ST_WRITE: begin
        if (stale_now || write_go) begin
          state_d = ST_READ;
          index_d = index_next;
          stale_d = 1'b0;
        end
        if (write_go) corrected_d = corrected_plus_one;
      end

      // Hold an illegal state so that the heartbeat stops
      default: ;
    endcase

    // Rearm the report once the host rewrites the reported word
    if (reported_q && host_write_i && host_index_i == reported_index_q) reported_d = 1'b0;
  end

  always @(posedge clk) begin
    if (found_single) buffer_reg <= rd_code_i;
  end

  // Outputs
  assign sh_en_o = read_go | write_go;
  assign sh_we_o = st_write;
  assign sh_index_o = index_q;
  assign sh_code_o = buffer_reg;
  assign result_o = issued_q[2];
  assign double_o = found_double;
  assign fault_o = found_double & ~reported_q;
  assign corrected_o = corrected_q;
  assign uncorrectable_o = uncorrectable_q;
  assign legal_o = (state_q <= ST_WRITE);
  assign mismatch_o = mismatch_control | mismatch_report | mismatch_counts | mismatch_issued;

endmodule
