// Bounded trigger proof harness

`include "tk_defs.vh"

module trigger_bmc_harness #(
    parameter N_ENG = `TK_N_ENG,
    parameter N_OUT = `TK_N_OUT,
    parameter [`TK_LAT_W-1:0] LATENCY = 8'd96,
    parameter [`TK_WIN_W-1:0] WINDOW = 6'd1,
    parameter CHECK_DECISION = 1,
    parameter CHECK_FLIGHT = 0
) (
    input clk,
    input evt_fire,
    input [`TK_FE_SUM_W-1:0] evt_summary,
    input local_rst,
    input settle,
    input out_settle,
    input busy,
    input commit_inhibit,
    input unit_inhibit,
    input msg_room,
    input nn_valid,
    input [N_OUT-1:0] nn_spikes,
    input [`TK_NNF_W-1:0] nn_flags,
    input [N_ENG-1:0] presc_pass,
    input [`TK_LAT_W-1:0] latency,
    input [`TK_WIN_W-1:0] window,
    input [N_ENG-1:0] eng_enable,
    input [N_ENG*`TK_COND_W-1:0] eng_require,
    input [N_ENG*`TK_COND_W-1:0] eng_forbid,
    input [`TK_FLAG_W-1:0] policy,
    input [`TK_DEADTIME_W-1:0] deadtime
);

  localparam GAP_W = 7;
  localparam GAP_MAX = 7'd127;

  // Reset in the first cycle only
  reg first_reg = 1'b1;

  always @(posedge clk) begin
    first_reg <= 1'b0;
  end

  wire rst_n = !first_reg;

  // Count the time base from the end of reset
  reg [`TK_TIMEBASE_W-1:0] timebase_reg;

  always @(posedge clk) begin
    if (!rst_n) timebase_reg <= 0;
    else timebase_reg <= timebase_reg + 1'b1;
  end

  // Hold the configuration between events. Latency and window are fixed by parameters
  // because symbolic values make the unrolled problem too slow.
  reg [`TK_LAT_W-1:0] latency_reg;
  reg [`TK_WIN_W-1:0] window_reg;
  reg [N_ENG-1:0] eng_enable_reg;
  reg [N_ENG*`TK_COND_W-1:0] eng_require_reg;
  reg [N_ENG*`TK_COND_W-1:0] eng_forbid_reg;
  reg [`TK_FLAG_W-1:0] policy_reg;
  reg [`TK_DEADTIME_W-1:0] deadtime_reg;

  always @(posedge clk) begin
    latency_reg <= latency;
    window_reg <= window;
    eng_enable_reg <= eng_enable;
    eng_require_reg <= eng_require;
    eng_forbid_reg <= eng_forbid;
    policy_reg <= policy;
    deadtime_reg <= deadtime;
  end

  always @(*) begin
    assume (latency == LATENCY);
    assume (window == WINDOW);
    if (!first_reg) begin
      assume (latency == latency_reg);
      assume (window == window_reg);
      assume (eng_enable == eng_enable_reg);
      assume (eng_require == eng_require_reg);
      assume (eng_forbid == eng_forbid_reg);
      assume (policy == policy_reg);
      assume (deadtime == deadtime_reg);
    end
  end

  // Space events by at least W + 1 cycles, the first one opening after reset
  reg [GAP_W-1:0] gap_reg;
  wire evt_valid = rst_n && evt_fire && gap_reg >= {1'b0, window} + 1'b1;
  wire [`TK_TIMEBASE_W-1:0] evt_t0 = timebase_reg - window;

  always @(posedge clk) begin
    if (!rst_n || evt_valid) gap_reg <= 1;
    else if (gap_reg != GAP_MAX) gap_reg <= gap_reg + 1'b1;
  end

  // Keep the local reset inside its settle time. Summaries and neural outputs are held at
  // zero because free data through the in-flight queue's check bits slows the solver
  // about sixfold.
  always @(*) begin
    if (local_rst) assume (settle);
    assume (evt_summary == 0);
    assume (!nn_valid);
  end

  wire trigger_accept;
  wire decide_stb;
  wire [`TK_CLASS_W-1:0] decide_class;
  wire [N_ENG-1:0] eng_fired;
  wire [N_ENG-1:0] eng_passed;
  wire [N_ENG-1:0] presc_step;
  wire acc_stb;
  wire [`TK_SUM_W-1:0] acc_summary;
  wire [N_OUT-1:0] acc_neural;
  wire cycle_dead;
  wire in_flight;
  wire flight_ecc_fault;
  wire heartbeat;
  wire tmr_mismatch;

  tk_trigger #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) u_dut (
      .clk               (clk),
      .rst_n             (rst_n),
      .local_rst_i       (local_rst),
      .settle_i          (settle),
      .out_settle_i      (out_settle),
      .timebase_i        (timebase_reg),
      .busy_i            (busy),
      .commit_inhibit_i  (commit_inhibit),
      .unit_inhibit_i    (unit_inhibit),
      .msg_room_i        (msg_room),
      .evt_valid_i       (evt_valid),
      .evt_t0_i          (evt_t0),
      .evt_summary_i     (evt_summary),
      .nn_valid_i        (nn_valid),
      .nn_spikes_i       (nn_spikes),
      .nn_flags_i        (nn_flags),
      .presc_pass_i      (presc_pass),
      .cfg_latency_i     (latency),
      .cfg_window_i      (window),
      .cfg_eng_enable_i  (eng_enable),
      .cfg_eng_require_i (eng_require),
      .cfg_eng_forbid_i  (eng_forbid),
      .cfg_policy_i      (policy),
      .cfg_deadtime_i    (deadtime),
      .trigger_accept_o  (trigger_accept),
      .decide_stb_o      (decide_stb),
      .decide_class_o    (decide_class),
      .eng_fired_o       (eng_fired),
      .eng_passed_o      (eng_passed),
      .presc_step_o      (presc_step),
      .acc_stb_o         (acc_stb),
      .acc_summary_o     (acc_summary),
      .acc_neural_o      (acc_neural),
      .cycle_dead_o      (cycle_dead),
      .in_flight_o       (in_flight),
      .flight_ecc_fault_o(flight_ecc_fault),
      .heartbeat_o       (heartbeat),
      .tmr_mismatch_o    (tmr_mismatch)
  );

  // Assert the decision time of every event
  generate
    if (CHECK_DECISION != 0) begin : g_decision
      // Mark the due cycle of each event by the low byte of t0 + L. An event waits fewer than
      // 256 cycles, so marks never alias.
      reg [255:0] due_reg;
      wire [7:0] due_slot = evt_t0[7:0] + latency;
      wire [7:0] now_slot = timebase_reg[7:0];
      wire due_now = due_reg[now_slot];

      always @(posedge clk) begin
        if (!rst_n) begin
          due_reg <= 256'd0;
        end else begin
          due_reg[now_slot] <= 1'b0;
          if (evt_valid) due_reg[due_slot] <= 1'b1;
        end
      end

      // Count events not yet decided
      reg [7:0] outstanding_reg;

      always @(posedge clk) begin
        if (!rst_n) outstanding_reg <= 8'd0;
        else outstanding_reg <= outstanding_reg + {7'd0, evt_valid} - {7'd0, decide_stb};
      end

      // Decide exactly at t0 + L and never otherwise
      always @(posedge clk) begin
        if (rst_n) a_decide_on_time : assert (decide_stb == due_now);
      end

      // Decide only an outstanding event
      always @(posedge clk) begin
        if (rst_n) a_decide_outstanding : assert (!decide_stb || outstanding_reg != 8'd0);
      end
    end
  endgenerate

  // Never fill the in-flight queue
  generate
    if (CHECK_FLIGHT != 0) begin : g_flight
      always @(posedge clk) begin
        if (rst_n) a_flight_not_full : assert (!u_dut.flight_full);
      end
    end
  endgenerate

endmodule
