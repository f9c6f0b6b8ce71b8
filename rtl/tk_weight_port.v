// Host weight access port

`include "tk_defs.vh"

module tk_weight_port #(
    parameter LAYER = 0,
    parameter N_IDX = 16,
    parameter N_ROWS = 64,
    parameter SLOT_LSB = 2,
    parameter WRITE_PHASE = 0,
    parameter READ_PHASE = 3
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input hold_i,
    input [`TK_TICK_W-1:0] phase_i,
    input wt_req_i,
    input wt_write_i,
    input [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_i,
    input [`TK_ROW_DATA_W-1:0] wt_wdata_i,
    output wt_ack_o,
    output wt_err_o,
    output [`TK_ROW_DATA_W-1:0] wt_rdata_o,
    output [1:0] wt_status_o,
    output host_go_o,
    output [`TK_WADDR_IDX_W-1:0] host_idx_o,
    output [`TK_WADDR_ROW_W-1:0] host_row_o,
    output [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] host_code_o,
    input [`TK_ROW_DATA_W+`TK_ROW_CHECK_W-1:0] rd_code_i,
    input rd_single_i,
    input rd_double_i,
    output mismatch_o
);

  localparam ADDR_W = `TK_WADDR_IDX_W + `TK_WADDR_ROW_W + 1;
  localparam CODE_W = `TK_ROW_DATA_W + `TK_ROW_CHECK_W;
  localparam DW = `TK_ROW_DATA_W;
  localparam SW = `TK_TICK_W;
  localparam IW = `TK_WADDR_IDX_W;
  localparam RW = `TK_WADDR_ROW_W;

  localparam [2:0] ST_IDLE = 3'd0;
  localparam [2:0] ST_CHECK = 3'd1;
  localparam [2:0] ST_WRITE = 3'd2;
  localparam [2:0] ST_READ = 3'd3;
  localparam [2:0] ST_ACK = 3'd4;
  localparam [2:0] ST_RELEASE = 3'd5;

  wire [2:0] state_reg;
  reg [2:0] state_next;
  wire write_reg;
  wire held_reg;
  wire [IW-1:0] idx_reg;
  wire [RW-1:0] row_reg;
  reg [CODE_W-1:0] code_reg;
  wire [CODE_W-1:0] rdata_reg;
  wire [1:0] status_reg;

  // Slot of the addressed row and its phases
  wire [SW-1:0] row_slot = row_reg[SLOT_LSB+:SW];
  wire [SW-1:0] go_phase = row_slot + WRITE_PHASE[SW-1:0] - 1'b1;
  wire [SW-1:0] capture_phase = row_slot + READ_PHASE[SW-1:0];
  wire addressed = wt_req_i && (wt_addr_i[ADDR_W-1] == LAYER[0]);
  localparam [IW:0] IDX_LIMIT = N_IDX;
  localparam [RW:0] ROW_LIMIT = N_ROWS;
  wire bad_target = ({1'b0, idx_reg} >= IDX_LIMIT) || ({1'b0, row_reg} >= ROW_LIMIT);
  wire refused = bad_target || (write_reg && !held_reg);
  wire take = (state_reg == ST_IDLE) && addressed;
  wire go = (state_reg == ST_WRITE) && (phase_i == go_phase);
  wire capture = (state_reg == ST_READ) && (phase_i == capture_phase);

  wire [CODE_W-1:0] code;

  // Encode the host row as it is taken, so the held row is a code word
  tk_secded_enc #(
      .DATA_W(DW)
  ) u_enc (
      .data_i(wt_wdata_i),
      .code_o(code)
  );

  // Request sequence; the cycle after the acknowledge ignores the request, which may still be high
  always @* begin
    state_next = state_reg;
    case (state_reg)
      ST_IDLE: if (addressed) state_next = ST_CHECK;
      ST_CHECK: begin
        if (refused) begin
          state_next = ST_ACK;
        end else if (write_reg) begin
          state_next = ST_WRITE;
        end else begin
          state_next = ST_READ;
        end
      end
      ST_WRITE: if (go) state_next = ST_ACK;
      ST_READ: if (capture) state_next = ST_ACK;
      ST_ACK: state_next = ST_RELEASE;
      ST_RELEASE: state_next = ST_IDLE;
      default: state_next = ST_IDLE;
    endcase
  end

  // Triplicate the state, because an upset into ST_WRITE would write a stale row
  wire state_mismatch;

  tk_tmr_reg #(
      .WIDTH      (3),
      .RESET_VALUE(ST_IDLE)
  ) u_state (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (local_rst_i ? ST_IDLE : state_next),
      .q_o       (state_reg),
      .mismatch_o(state_mismatch)
  );

  // Capture the request. Its kind and target are triplicated, because an upset would write a
  // row into another slot or turn a read into a write.
  wire request_mismatch;

  tk_tmr_reg #(
      .WIDTH(2 + IW + RW)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (take),
      .d_i       ({wt_write_i, hold_i, wt_addr_i[RW+:IW], wt_addr_i[RW-1:0]}),
      .q_o       ({write_reg, held_reg, idx_reg, row_reg}),
      .mismatch_o(request_mismatch)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      code_reg <= {CODE_W{1'b0}};
    end else if (take) begin
      code_reg <= code;
    end
  end

  // Read code word and status as corrected in the compute slot, triplicated, because an upset
  // would return a wrong row for every poll of the last read. The code word is the bank's coded
  // copy and is decoded here, so an upset of the bank's decoded row never reaches NN_RDATA.
  // The status comes from the bank's flags, as the copy of a corrected row is clean.
  wire rdata_mismatch;
  wire status_mismatch;

  tk_tmr_reg #(
      .WIDTH(CODE_W)
  ) u_rdata (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (capture),
      .d_i       (rd_code_i),
      .q_o       (rdata_reg),
      .mismatch_o(rdata_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(2)
  ) u_wstatus (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (capture),
      .d_i       ({rd_double_i, rd_single_i && !rd_double_i}),
      .q_o       (status_reg),
      .mismatch_o(status_mismatch)
  );

  // Decode the read-back at the port
  wire [DW-1:0] rdata;
  wire rdata_single;
  wire rdata_double;

  tk_secded_dec #(
      .DATA_W(DW)
  ) u_dec (
      .code_i      (rdata_reg),
      .data_o      (rdata),
      .single_err_o(rdata_single),
      .double_err_o(rdata_double)
  );

  // The read code is clean unless the row was uncorrectable, which the status already gives
  wire unused_flags = &{1'b0, rdata_single, rdata_double};

  // Pass the triplet mismatches on unregistered, so that the layer counts them in the same cycle
  // as its own triplets
  wire any_mismatch = state_mismatch || request_mismatch || rdata_mismatch || status_mismatch;

  assign wt_ack_o = (state_reg == ST_ACK);
  assign wt_err_o = (state_reg == ST_ACK) && refused;
  assign wt_rdata_o = rdata;
  assign wt_status_o = status_reg;
  assign host_go_o = go;
  assign host_idx_o = idx_reg;
  assign host_row_o = row_reg;
  assign host_code_o = code_reg;
  assign mismatch_o = any_mismatch;

endmodule
