// Tiaki-TRG PPS time tag

`include "tk_defs.vh"

module tk_timetag (
    input clk,
    input rst_n,

    input pps_i,
    input [`TK_TAG_SEC_W-1:0] mission_time_i,
    input mission_time_valid_i,
    input [`TK_TAG_CYC_W-1:0] cfg_nominal_i,
    input [23:0] cfg_tolerance_i,

    output [`TK_TAG_W-1:0] time_tag_o,
    output flywheel_o,
    output early_o,
    output step_o,
    output mismatch_o
);

  localparam CYC_W = `TK_TAG_CYC_W;
  localparam SEC_W = `TK_TAG_SEC_W;
  localparam WIDE_W = CYC_W + 1;
  localparam TOL_W = 24;

  // Detect PPS edges after the synchronizer
  wire pps_sync;
  wire pps_prev;
  wire pps_edge;

  tk_sync_2ff #(
      .WIDTH(1)
  ) u_pps_sync (
      .clk    (clk),
      .rst_n  (rst_n),
      .async_i(pps_i),
      .sync_o (pps_sync)
  );

  assign pps_edge = pps_sync && !pps_prev;

  // Hold the time tag state
  wire [CYC_W-1:0] cyc;
  wire [SEC_W-1:0] sec;
  wire flywheel;
  wire spacing_seen;
  wire [WIDE_W-1:0] spacing;
  wire pending_valid;
  wire [SEC_W-1:0] pending_sec;

  reg [CYC_W-1:0] cyc_next;
  reg [SEC_W-1:0] sec_next;
  reg flywheel_next;
  reg spacing_seen_next;
  reg [WIDE_W-1:0] spacing_next;
  reg restart;
  reg early;
  reg step;

  // Compare against the nominal period and its tolerance
  wire [WIDE_W-1:0] count_next;
  wire [WIDE_W-1:0] nominal;
  wire [WIDE_W-1:0] period_min;
  wire [WIDE_W-1:0] period_max;
  wire [WIDE_W-1:0] half_period;
  wire [SEC_W-1:0] sec_inc;
  wire spacing_ok;

  assign count_next = {1'b0, cyc} + 1'b1;
  assign nominal = {1'b0, cfg_nominal_i};
  assign period_min = nominal - {{(WIDE_W - TOL_W) {1'b0}}, cfg_tolerance_i};
  assign period_max = nominal + {{(WIDE_W - TOL_W) {1'b0}}, cfg_tolerance_i};
  assign half_period = {2'b00, cfg_nominal_i[CYC_W-1:1]};
  assign sec_inc = sec + 1'b1;
  assign spacing_ok = spacing_seen && (spacing >= period_min) && (spacing <= period_max);

  always @(*) begin
    cyc_next = count_next[CYC_W-1:0];
    sec_next = sec;
    flywheel_next = flywheel;
    spacing_seen_next = 1'b0;
    spacing_next = {WIDE_W{1'b0}};
    restart = 1'b0;
    early = 1'b0;
    step = 1'b0;
    if (!flywheel) begin
      if (pps_edge && count_next >= period_min) begin
        restart  = 1'b1;
        cyc_next = {CYC_W{1'b0}};
        sec_next = pending_valid ? pending_sec : sec_inc;
      end else if (pps_edge) begin
        early = 1'b1;
      end else if (count_next > period_max) begin
        flywheel_next = 1'b1;
        cyc_next = count_next[CYC_W-1:0] - cfg_nominal_i;
        sec_next = sec_inc;
      end
    end else begin
      // Run at the nominal period and measure the spacing between edges
      if (count_next >= nominal) begin
        cyc_next = {CYC_W{1'b0}};
        sec_next = sec_inc;
      end
      spacing_seen_next = spacing_seen;
      spacing_next = (&spacing) ? spacing : spacing + 1'b1;
      if (pps_edge && spacing_ok) begin
        restart = 1'b1;
        step = 1'b1;
        flywheel_next = 1'b0;
        cyc_next = {CYC_W{1'b0}};
        if (pending_valid) begin
          sec_next = pending_sec;
        end else if (count_next >= half_period) begin
          sec_next = sec_inc;
        end else begin
          sec_next = sec;
        end
        spacing_seen_next = 1'b0;
        spacing_next = {WIDE_W{1'b0}};
      end else if (pps_edge) begin
        spacing_seen_next = 1'b1;
        spacing_next = {{(WIDE_W - 1) {1'b0}}, 1'b1};
      end
    end
  end

  // A strobe in the restart cycle stays pending for the next second
  reg pending_valid_next;
  reg [SEC_W-1:0] pending_sec_next;

  always @(*) begin
    pending_valid_next = pending_valid;
    pending_sec_next   = pending_sec;
    if (mission_time_valid_i) begin
      pending_valid_next = 1'b1;
      pending_sec_next   = mission_time_i;
    end else if (restart) begin
      pending_valid_next = 1'b0;
    end
  end

  // Triplicate the time tag state
  wire [1:0] state_mismatch;

  tk_tmr_reg #(
      .WIDTH(CYC_W + SEC_W)
  ) u_tag (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({sec_next, cyc_next}),
      .q_o       ({sec, cyc}),
      .mismatch_o(state_mismatch[0])
  );

  tk_tmr_reg #(
      .WIDTH(4 + WIDE_W + SEC_W)
  ) u_control (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        pps_sync,
        flywheel_next,
        spacing_seen_next,
        pending_valid_next,
        spacing_next,
        pending_sec_next
      }),
      .q_o({pps_prev, flywheel, spacing_seen, pending_valid, spacing, pending_sec}),
      .mismatch_o(state_mismatch[1])
  );

  assign time_tag_o = {sec, cyc};
  assign flywheel_o = flywheel;
  assign early_o = early;
  assign step_o = step;
  assign mismatch_o = |state_mismatch;

endmodule
