// APB4 slave transfer control

`include "tk_defs.vh"

module tk_cfg_apb #(
    parameter N_CORES = `TK_N_CORES,
    parameter N_OUT   = `TK_N_OUT
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input                       s_apb_psel,
    input                       s_apb_penable,
    input                       s_apb_pwrite,
    input  [`TK_APB_ADDR_W-1:0] s_apb_paddr,
    input  [              31:0] s_apb_pwdata,
    input  [               3:0] s_apb_pstrb,
    output [              31:0] s_apb_prdata,
    output                      s_apb_pready,
    output                      s_apb_pslverr,

    input                   init_busy_i,
    input                   shadow_hold_i,
    input [`TK_N_UNITS-1:0] unit_rst_i,

    // Decode of the held address
    output                      capture_o,
    output [`TK_APB_ADDR_W-1:0] addr_o,
    input  [              31:0] reg_rdata_i,
    input                       reg_readable_i,
    input                       reg_writable_i,
    input                       reg_hm_status_i,
    input  [               4:0] reg_hm_flags_i,
    input                       reg_shadow_i,
    input                       reg_unit_blocked_i,
    input                       shadow_mapped_i,
    input  [              31:0] shadow_mask_i,

    // Shadow port
    output                       sh_en_o,
    output                       sh_we_o,
    output [`TK_CFG_INDEX_W-1:0] sh_index_o,
    output [               31:0] sh_wdata_o,
    input                        sh_rd_valid_i,
    input  [               31:0] sh_rd_data_i,

    // Control register and pulses
    output commit_req_o,
    output nn_hold_o,
    output irq_enable_o,
    output snapshot_o,
    output fault_pop_o,
    output masklog_pop_o,

    // Health monitor rate read
    output                  rate_rd_req_o,
    input                   rate_rd_ack_i,
    input  [`TK_RATE_W-1:0] rate_rd_data_i,

    // Weight access
    output                                     wt_req_o,
    output                                     wt_write_o,
    output [`TK_WADDR_IDX_W+`TK_WADDR_ROW_W:0] wt_addr_o,
    output [               `TK_ROW_DATA_W-1:0] wt_wdata_o,
    input                                      l1_wt_ack_i,
    input                                      l1_wt_err_i,
    input  [               `TK_ROW_DATA_W-1:0] l1_wt_rdata_i,
    input  [                              1:0] l1_wt_status_i,
    input                                      l2_wt_ack_i,
    input                                      l2_wt_err_i,
    input  [               `TK_ROW_DATA_W-1:0] l2_wt_rdata_i,
    input  [                              1:0] l2_wt_status_i,

    output [31:0] ctrl_o,
    output [31:0] nn_waddr_o,
    output [31:0] nn_wdata_lo_o,
    output [31:0] nn_wdata_hi_o,
    output [31:0] nn_rdata_lo_o,
    output [31:0] nn_rdata_hi_o,
    output [31:0] nn_wstatus_o,
    output        state_ok_o,
    output        mismatch_o
);

  localparam AW = `TK_APB_ADDR_W;
  localparam WA_W = `TK_WADDR_IDX_W + `TK_WADDR_ROW_W + 1;
  localparam HI_W = `TK_ROW_DATA_W - 32;
  localparam [3:0] STRB_FULL = 4'hF;
  localparam [31:0] CORE_COUNT = N_CORES;
  localparam [31:0] OUT_COUNT = N_OUT;

  // Transfer states
  localparam STATE_W = 3;
  localparam [STATE_W-1:0] ST_IDLE = 3'd0;
  localparam [STATE_W-1:0] ST_EVAL = 3'd1;
  localparam [STATE_W-1:0] ST_SHADOW = 3'd2;
  localparam [STATE_W-1:0] ST_RATE = 3'd3;
  localparam [STATE_W-1:0] ST_WEIGHT = 3'd4;
  localparam [STATE_W-1:0] ST_RESP = 3'd5;

  wire [STATE_W-1:0] state_reg;
  reg [STATE_W-1:0] state_next;
  wire [AW-1:0] addr_reg;
  wire write_reg;
  wire [31:0] wdata_reg;
  wire [3:0] strb_reg;

  // Weight access registers
  wire [WA_W-1:0] nn_waddr_reg;
  wire [31:0] nn_wdata_lo_reg;
  wire [HI_W-1:0] nn_wdata_hi_reg;
  wire [31:0] nn_rdata_lo_reg;
  wire [HI_W-1:0] nn_rdata_hi_reg;
  wire [1:0] nn_wstatus_reg;

  // Triplet mismatch flags
  wire mismatch_control;
  wire mismatch_request;
  wire mismatch_waddr;
  wire mismatch_wdata_lo;
  wire mismatch_wdata_hi;
  wire mismatch_rdata;
  wire mismatch_prdata;

  // Held access
  wire st_eval = (state_reg == ST_EVAL);
  wire strb_ok = (strb_reg == STRB_FULL);
  wire write_ok = write_reg & strb_ok & reg_writable_i & ~reg_unit_blocked_i;
  wire shadow_free = ~shadow_hold_i;

  wire addr_ctrl = (addr_reg == `TK_REG_CTRL);
  wire addr_snap = (addr_reg == `TK_REG_CNT_SNAP);
  wire addr_fault_pop = (addr_reg == `TK_REG_FAULT_POP);
  wire addr_mask_pop = (addr_reg == `TK_REG_MASKLOG_POP);
  wire addr_waddr = (addr_reg == `TK_REG_NN_WADDR);
  wire addr_wdata_lo = (addr_reg == `TK_REG_NN_WDATA_LO);
  wire addr_wdata_hi = (addr_reg == `TK_REG_NN_WDATA_HI);
  wire addr_wcmd = (addr_reg == `TK_REG_NN_WCMD);

  // Weight command check
  wire [1:0] command = wdata_reg[1:0];
  wire layer_two = nn_waddr_reg[WA_W-1];
  wire [`TK_WADDR_IDX_W-1:0] target = nn_waddr_reg[`TK_WADDR_ROW_W+:`TK_WADDR_IDX_W];
  wire [`TK_WADDR_ROW_W-1:0] row = nn_waddr_reg[`TK_WADDR_ROW_W-1:0];
  wire target_ok = layer_two ? ({28'd0, target} < OUT_COUNT && {26'd0, row} < CORE_COUNT) :
      ({28'd0, target} < CORE_COUNT);
  wire command_ok = (command != 2'b11) & target_ok;
  wire command_start = st_eval & ~reg_shadow_i & write_ok & addr_wcmd & (command != 2'b00) &
      command_ok;

  // Shadow access
  wire shadow_go = st_eval & reg_shadow_i & shadow_free;
  wire shadow_write = shadow_go & write_reg & strb_ok & shadow_mapped_i;
  wire shadow_read = shadow_go & ~write_reg & shadow_mapped_i;

  assign sh_en_o = shadow_write | shadow_read;
  assign sh_we_o = write_reg;
  assign sh_index_o = addr_reg[`TK_CFG_INDEX_W+1:2];
  assign sh_wdata_o = wdata_reg & shadow_mask_i;

  // Register writes take effect in the access cycle
  wire reg_write = st_eval & ~reg_shadow_i & write_ok;

  assign commit_req_o = reg_write & addr_ctrl & wdata_reg[`TK_CTRL_COMMIT];
  assign snapshot_o = reg_write & addr_snap;
  assign fault_pop_o = reg_write & addr_fault_pop;
  assign masklog_pop_o = reg_write & addr_mask_pop;

  // Control bits, triplicated
  wire nn_hold_q;
  wire irq_en_q;

  wire mismatch_ctrl;

  tk_tmr_reg #(
      .WIDTH(2)
  ) u_ctrl (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (reg_write & addr_ctrl),
      .d_i       ({wdata_reg[`TK_CTRL_IRQ_EN], wdata_reg[`TK_CTRL_NN_HOLD]}),
      .q_o       ({irq_en_q, nn_hold_q}),
      .mismatch_o(mismatch_ctrl)
  );

  assign nn_hold_o = nn_hold_q;
  assign irq_enable_o = irq_en_q;

  // Weight registers
  wire weight_ack = layer_two ? l2_wt_ack_i : l1_wt_ack_i;
  wire weight_err = layer_two ? l2_wt_err_i : l1_wt_err_i;
  wire [`TK_ROW_DATA_W-1:0] weight_rdata = layer_two ? l2_wt_rdata_i : l1_wt_rdata_i;
  wire [1:0] weight_status = layer_two ? l2_wt_status_i : l1_wt_status_i;
  wire weight_abort = unit_rst_i[`TK_UNIT_L1] | unit_rst_i[`TK_UNIT_L2];
  wire weight_read_done = (state_reg == ST_WEIGHT) & weight_ack & ~weight_err & ~wt_write_o &
      ~weight_abort;

  // Keep the row address and data of a weight write in triplets, because an
  // upset between the register writes and the command would store a wrong row
  tk_tmr_reg #(
      .WIDTH(WA_W)
  ) u_waddr (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (reg_write & addr_waddr),
      .d_i       (wdata_reg[WA_W-1:0]),
      .q_o       (nn_waddr_reg),
      .mismatch_o(mismatch_waddr)
  );

  tk_tmr_reg #(
      .WIDTH(32)
  ) u_wdata_lo (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (reg_write & addr_wdata_lo),
      .d_i       (wdata_reg),
      .q_o       (nn_wdata_lo_reg),
      .mismatch_o(mismatch_wdata_lo)
  );

  tk_tmr_reg #(
      .WIDTH(HI_W)
  ) u_wdata_hi (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (reg_write & addr_wdata_hi),
      .d_i       (wdata_reg[HI_W-1:0]),
      .q_o       (nn_wdata_hi_reg),
      .mismatch_o(mismatch_wdata_hi)
  );

  // Hold the last weight read in a triplet, because software reads it back
  // later and a single upset would return a wrong row or status
  tk_tmr_reg #(
      .WIDTH(`TK_ROW_DATA_W + 2)
  ) u_rdata (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (weight_read_done),
      .d_i       ({weight_status, weight_rdata}),
      .q_o       ({nn_wstatus_reg, nn_rdata_hi_reg, nn_rdata_lo_reg}),
      .mismatch_o(mismatch_rdata)
  );

  assign wt_addr_o  = nn_waddr_reg;
  assign wt_wdata_o = {nn_wdata_hi_reg, nn_wdata_lo_reg};

  // Transfer state machine
  reg respond;
  reg resp_error;

  always @(*) begin
    state_next = state_reg;
    respond = 1'b0;
    resp_error = 1'b0;
    case (state_reg)
      ST_IDLE: begin
        if (s_apb_psel && !init_busy_i) state_next = ST_EVAL;
      end

      ST_EVAL: begin
        if (reg_shadow_i) begin
          // Shadow accesses wait for the commit copy to end
          if (shadow_free) begin
            if (shadow_read) state_next = ST_SHADOW;
            else begin
              respond = 1'b1;
              resp_error = ~shadow_write;
            end
          end
        end else if (reg_unit_blocked_i) begin
          respond = 1'b1;
          resp_error = 1'b1;
        end else if (reg_hm_status_i) begin
          if (write_reg) begin
            respond = 1'b1;
            resp_error = 1'b1;
          end else state_next = ST_RATE;
        end else if (write_reg) begin
          if (command_start) state_next = ST_WEIGHT;
          else begin
            respond = 1'b1;
            resp_error = ~write_ok | (addr_wcmd & ~command_ok & (command != 2'b00));
          end
        end else begin
          respond = 1'b1;
          resp_error = ~reg_readable_i;
        end
      end

      ST_SHADOW: begin
        if (sh_rd_valid_i) respond = 1'b1;
      end

      ST_RATE: begin
        if (unit_rst_i[`TK_UNIT_HEALTH]) begin
          respond = 1'b1;
          resp_error = 1'b1;
        end else if (rate_rd_ack_i) respond = 1'b1;
      end

      ST_WEIGHT: begin
        if (weight_abort) begin
          respond = 1'b1;
          resp_error = 1'b1;
        end else if (weight_ack) begin
          respond = 1'b1;
          resp_error = weight_err;
        end
      end

      default: state_next = ST_IDLE;
    endcase
    if (respond) state_next = ST_RESP;
  end

  // Keep the transfer state, the response and the command kind in one triplet,
  // because a single upset in them could start a health or weight request with
  // no access, turn a weight read into a write, or end an access early. The
  // health and weight requests decode the voted state.
  localparam CONTROL_W = STATE_W + 3;

  wire pready_q;
  wire pslverr_q;
  wire wt_write_q;
  wire wt_write_d = command_start ? command[`TK_WCMD_WRITE] : wt_write_q;

  tk_tmr_reg #(
      .WIDTH(CONTROL_W)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i       (local_rst_i ? {ST_IDLE, 3'b000} :
                                {state_next, respond, respond & resp_error, wt_write_d}),
      .q_o({state_reg, pready_q, pslverr_q, wt_write_q}),
      .mismatch_o(mismatch_control)
  );

  // Read data of the responding state, decoded apart from the state machine
  // so the register multiplexer meets the clock. Every other response reads zero.
  wire read_register = st_eval & ~reg_shadow_i & ~reg_unit_blocked_i & ~reg_hm_status_i &
      ~write_reg & reg_readable_i;
  wire read_shadow = (state_reg == ST_SHADOW) & sh_rd_valid_i;
  wire read_rate = (state_reg == ST_RATE) & ~unit_rst_i[`TK_UNIT_HEALTH] & rate_rd_ack_i;
  wire [31:0] read_data = ({32{read_register}} & reg_rdata_i) |
      ({32{read_shadow}} & sh_rd_data_i) |
      ({32{read_rate}} & {3'd0, reg_hm_flags_i, rate_rd_data_i});

  // Drive the read data from a voted triplet, because an upset in a single
  // register would return one wrong read. The vote fits in the output budget.
  tk_tmr_reg #(
      .WIDTH(32)
  ) u_prdata (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (local_rst_i ? 32'd0 : read_data),
      .q_o       (s_apb_prdata),
      .mismatch_o(mismatch_prdata)
  );

  assign s_apb_pready = pready_q;
  assign s_apb_pslverr = pslverr_q;
  assign rate_rd_req_o = (state_reg == ST_RATE);
  assign wt_req_o = (state_reg == ST_WEIGHT);
  assign wt_write_o = wt_write_q;

  // Capture the request from its first selected cycle, triplicated, because a
  // shadow write can be held for a whole commit
  localparam REQUEST_W = AW + 1 + 32 + 4;

  tk_tmr_reg #(
      .WIDTH(REQUEST_W)
  ) u_request (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (capture_o),
      .d_i       ({s_apb_paddr, s_apb_pwrite, s_apb_pwdata, s_apb_pstrb}),
      .q_o       ({addr_reg, write_reg, wdata_reg, strb_reg}),
      .mismatch_o(mismatch_request)
  );

  assign capture_o = (state_reg == ST_IDLE);
  assign addr_o = addr_reg;

  // Read views
  assign ctrl_o = {23'd0, irq_en_q, 6'd0, nn_hold_q, 1'b0};
  assign nn_waddr_o = {{(32 - WA_W) {1'b0}}, nn_waddr_reg};
  assign nn_wdata_lo_o = nn_wdata_lo_reg;
  assign nn_wdata_hi_o = {{(32 - HI_W) {1'b0}}, nn_wdata_hi_reg};
  assign nn_rdata_lo_o = nn_rdata_lo_reg;
  assign nn_rdata_hi_o = {{(32 - HI_W) {1'b0}}, nn_rdata_hi_reg};
  assign nn_wstatus_o = {30'd0, nn_wstatus_reg};

  assign state_ok_o = (state_reg <= ST_RESP);
  assign mismatch_o = mismatch_control | mismatch_request | mismatch_ctrl | mismatch_waddr |
      mismatch_wdata_lo | mismatch_wdata_hi | mismatch_rdata | mismatch_prdata;

  wire unused_ok = &{1'b0, s_apb_penable, unit_rst_i};

endmodule
