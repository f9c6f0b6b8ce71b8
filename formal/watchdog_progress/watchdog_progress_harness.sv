// Watchdog resets a silent unit

`include "tk_defs.vh"

module watchdog_progress_harness (
    input clk,
    input [`TK_N_UNITS-1:0] heartbeat,
    input [`TK_TAG_W-1:0] time_tag,
    input [`TK_N_UNITS*`TK_WD_TIMEOUT_W-1:0] timeout,
    input [`TK_WD_LIMIT_W-1:0] limit,
    input [`TK_WD_WINDOW_W-1:0] window,
    input irq_enable,
    input cfg_ecc_fault,
    input cfg_crc_fault,
    input l1_ecc_fault,
    input l2_ecc_fault,
    input flight_ecc_fault,
    input safe_mode,
    input pop
);

  localparam NU = `TK_N_UNITS;
  localparam TW = `TK_WD_TIMEOUT_W;
  localparam SILENT_W = 5;

  // Allowed lateness of the local reset after the timeout, in cycles
  localparam [SILENT_W-1:0] LATE = 5'd2;

  // Keep timeouts short so that a proof covers several resets
  localparam [TW-1:0] TIMEOUT_MIN = 16'd4;
  localparam [TW-1:0] TIMEOUT_MAX = 16'd8;

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire rst_n = !first_reg;

  // Hold the timeouts, window and limit stable
  reg [NU*TW-1:0] timeout_reg;
  reg [`TK_WD_LIMIT_W-1:0] limit_reg;
  reg [`TK_WD_WINDOW_W-1:0] window_reg;

  always @(posedge clk) begin
    timeout_reg <= timeout;
    limit_reg   <= limit;
    window_reg  <= window;
  end

  always @(*) begin
    if (!first_reg) begin
      assume (timeout == timeout_reg);
      assume (limit == limit_reg);
      assume (window == window_reg);
    end
  end

  genvar u;
  generate
    for (u = 0; u < NU; u = u + 1) begin : g_range
      always @(*) begin
        assume (timeout[u*TW+:TW] >= TIMEOUT_MIN && timeout[u*TW+:TW] <= TIMEOUT_MAX);
      end
    end
  endgenerate

  wire [NU-1:0] unit_rst;
  wire [NU-1:0] unit_settle;
  wire front_inhibit;
  wire safe_request;
  wire fault_valid;
  wire [`TK_UNIT_W-1:0] fault_unit;
  wire [`TK_CAUSE_W-1:0] fault_cause;
  wire [`TK_TAG_W-1:0] fault_time;
  wire [5:0] fault_level;
  wire [`TK_SMALL_CNT_W-1:0] fault_overflow;
  wire [`TK_SMALL_CNT_W-1:0] reset_count;
  wire fault_irq;

  tk_fault_mgr u_dut (
      .clk             (clk),
      .rst_n           (rst_n),
      .heartbeat_i     (heartbeat),
      .time_tag_i      (time_tag),
      .cfg_timeout_i   (timeout),
      .cfg_limit_i     (limit),
      .cfg_window_i    (window),
      .irq_enable_i    (irq_enable),
      .cfg_ecc_fault_i (cfg_ecc_fault),
      .cfg_crc_fault_i (cfg_crc_fault),
      .l1_ecc_fault_i  (l1_ecc_fault),
      .l2_ecc_fault_i  (l2_ecc_fault),
      .flight_ecc_fault_i(flight_ecc_fault),
      .safe_mode_i     (safe_mode),
      .pop_i           (pop),
      .unit_rst_o      (unit_rst),
      .unit_settle_o   (unit_settle),
      .front_inhibit_o (front_inhibit),
      .safe_request_o  (safe_request),
      .fault_valid_o   (fault_valid),
      .fault_unit_o    (fault_unit),
      .fault_cause_o   (fault_cause),
      .fault_time_o    (fault_time),
      .fault_level_o   (fault_level),
      .fault_overflow_o(fault_overflow),
      .reset_count_o   (reset_count),
      .fault_irq_o     (fault_irq)
  );

  // Count each unit's silent cycles outside its reset and settle time
  generate
    for (u = 0; u < NU; u = u + 1) begin : g_unit
      reg [SILENT_W-1:0] silent_reg;
      reg rst_reg;
      wire [SILENT_W-1:0] limit_cycles = timeout[u*TW+:SILENT_W] + LATE;
      wire rst_rise = unit_rst[u] && !rst_reg;

      always @(posedge clk) begin
        rst_reg <= unit_rst[u];
      end

      always @(posedge clk) begin
        if (!rst_n || heartbeat[u] || unit_settle[u]) silent_reg <= 0;
        else if (silent_reg != {SILENT_W{1'b1}}) silent_reg <= silent_reg + 1'b1;
      end

      // Reset a silent unit within its timeout and the allowed lateness
      always @(posedge clk) begin
        if (rst_n) a_progress : assert (silent_reg <= limit_cycles);
      end

      // Never reset a unit that beat within its timeout
      always @(posedge clk) begin
        if (rst_n) a_no_early_reset : assert (!rst_rise || silent_reg >= timeout[u*TW+:SILENT_W]);
      end

      // Hold the unit in reset only inside its settle time
      always @(posedge clk) begin
        if (rst_n) a_rst_in_settle : assert (!unit_rst[u] || unit_settle[u]);
      end
    end
  endgenerate

endmodule
