// Tiaki-TRG trigger decision

`include "tk_defs.vh"

module tk_trigger #(
    parameter N_ENG = `TK_N_ENG,
    parameter N_OUT = `TK_N_OUT,
    parameter FLIGHT_DEPTH = `TK_FLIGHT_DEPTH,
    parameter LATENCY_MIN = `TK_LAT_MIN,
    parameter LATENCY_MAX = `TK_LAT_MAX
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,
    input out_settle_i,

    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input busy_i,
    input commit_inhibit_i,
    input unit_inhibit_i,
    input msg_room_i,

    input evt_valid_i,
    input [`TK_TIMEBASE_W-1:0] evt_t0_i,
    input [`TK_FE_SUM_W-1:0] evt_summary_i,

    input nn_valid_i,
    input [N_OUT-1:0] nn_spikes_i,
    input [`TK_NNF_W-1:0] nn_flags_i,

    input [N_ENG-1:0] presc_pass_i,

    input [`TK_LAT_W-1:0] cfg_latency_i,
    input [`TK_WIN_W-1:0] cfg_window_i,
    input [N_ENG-1:0] cfg_eng_enable_i,
    input [N_ENG*`TK_COND_W-1:0] cfg_eng_require_i,
    input [N_ENG*`TK_COND_W-1:0] cfg_eng_forbid_i,
    input [`TK_FLAG_W-1:0] cfg_policy_i,
    input [`TK_DEADTIME_W-1:0] cfg_deadtime_i,

    output trigger_accept_o,
    output decide_stb_o,
    output [`TK_CLASS_W-1:0] decide_class_o,
    output [N_ENG-1:0] eng_fired_o,
    output [N_ENG-1:0] eng_passed_o,
    output [N_ENG-1:0] presc_step_o,
    output acc_stb_o,
    output [`TK_SUM_W-1:0] acc_summary_o,
    output [N_OUT-1:0] acc_neural_o,
    output cycle_dead_o,
    output in_flight_o,
    output flight_ecc_fault_o,
    output flight_corrected_o,
    output heartbeat_o,
    output tmr_mismatch_o
);

  `include "tk_secded_width.vh"

  localparam TICK_IDX_W = 4;
  localparam SPAN_W = 2;
  localparam AGE_W = $clog2(LATENCY_MAX + 1) + 1;
  localparam T0_W = AGE_W > `TK_TICK_W + TICK_IDX_W ? AGE_W : `TK_TICK_W + TICK_IDX_W;
  localparam SUM_W = `TK_FE_SUM_W;
  localparam ENTRY_W = T0_W + SUM_W;
  localparam CHECK_W = tk_secded_chk_w(ENTRY_W);
  localparam CODE_W = ENTRY_W + CHECK_W;
  localparam LEVEL_W = $clog2(FLIGHT_DEPTH + 1);

  // The head leaves the queue this many cycles before its decision cycle,
  // one cycle for each stage between the due check and the decision register.
  localparam [`TK_LAT_W-1:0] LEAD = 8'd4;

  // Refuse a queue that can fill at LATENCY_MAX with W = 1, or a latency too
  // short for the head to reach the due check
  generate
    if (FLIGHT_DEPTH <= (LATENCY_MAX - 5) / 2 || LATENCY_MIN < 8 ||
        LATENCY_MAX > (1 << `TK_LAT_W) - 1 || LATENCY_MIN > LATENCY_MAX) begin : g_bad_size
      $error("tk_trigger: FLIGHT_DEPTH too small for LATENCY_MAX, or latency range out of reach");
    end
  endgenerate

  wire [`TK_LAT_W-1:0] due_age;
  wire [LEVEL_W-1:0] flight_level;
  wire flight_full;
  wire flight_empty;
  wire [CODE_W-1:0] flight_head;
  wire pop;
  wire head_valid_next;

  // Encode each closed window for the in-flight queue
  wire [CODE_W-1:0] entry_code;
  reg [CODE_W-1:0] push_code_reg;
  wire push_valid;
  wire push_mismatch;

  tk_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_entry_enc (
      .data_i({evt_t0_i[T0_W-1:0], evt_summary_i}),
      .code_o(entry_code)
  );

  always @(posedge clk) begin
    if (!rst_n) begin
      push_code_reg <= {CODE_W{1'b0}};
    end else if (evt_valid_i) begin
      push_code_reg <= entry_code;
    end
  end

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_push_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (evt_valid_i),
      .q_o       (push_valid),
      .mismatch_o(push_mismatch)
  );

  // Queue the events in flight
  wire flight_ptr_mismatch;

  tk_fifo #(
      .WIDTH   (CODE_W),
      .DEPTH   (FLIGHT_DEPTH),
      .TMR_PTRS(1)
  ) u_flight (
      .clk        (clk),
      .rst_n      (rst_n),
      .push_i     (push_valid),
      .push_data_i(push_code_reg),
      .full_o     (flight_full),
      .pop_i      (pop),
      .pop_data_o (flight_head),
      .empty_o    (flight_empty),
      .level_o    (flight_level),
      .mismatch_o (flight_ptr_mismatch)
  );

  // Register the head word, still coded, so an upset here is corrected too
  reg [CODE_W-1:0] head_code_reg;
  wire head_valid;
  wire head_mismatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      head_code_reg <= {CODE_W{1'b0}};
    end else begin
      head_code_reg <= flight_head;
    end
  end

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_head_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (head_valid_next),
      .q_o       (head_valid),
      .mismatch_o(head_mismatch)
  );

  // Decode the queue output, which is the head word of the next cycle. The
  // triplicated copy of its t0 always holds the t0 of the word in
  // head_code_reg.
  wire [ENTRY_W-1:0] flight_entry;
  wire flight_single_err;
  wire flight_uncorr;
  wire [T0_W-1:0] head_t0_early;
  wire head_t0_mismatch;

  tk_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_flight_dec (
      .code_i      (flight_head),
      .data_o      (flight_entry),
      .single_err_o(flight_single_err),
      .double_err_o(flight_uncorr)
  );

  tk_tmr_reg #(
      .WIDTH(T0_W)
  ) u_head_t0 (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (flight_entry[SUM_W+:T0_W]),
      .q_o       (head_t0_early),
      .mismatch_o(head_t0_mismatch)
  );

  // Keep the time base of the next cycle in a register, loaded with the input
  // plus two and reset to the time base of cycle 1. The time base advances by
  // exactly one every cycle, so this takes the late time base input off the
  // due check. It is triplicated because one flipped bit would move a
  // decision.
  localparam [T0_W-1:0] TIMEBASE_START = 1;
  localparam [T0_W-1:0] TIMEBASE_AHEAD = 2;

  wire [T0_W-1:0] timebase_ahead;
  wire timebase_mismatch;

  tk_tmr_reg #(
      .WIDTH      (T0_W),
      .RESET_VALUE(TIMEBASE_START)
  ) u_timebase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (timebase_i[T0_W-1:0] + TIMEBASE_AHEAD),
      .q_o       (timebase_ahead),
      .mismatch_o(timebase_mismatch)
  );

  // Check the queue output a cycle ahead and register the pop, so that the
  // queue write enables start from a register. A word entering the head
  // register is never past its due cycle, so a t0 equal to due_t0 is enough
  // for it, and this compare is shorter after the decoder than an age compare.
  // A head already in the register is compared by its age, so it also leaves
  // when overdue.
  wire [T0_W-1:0] due_t0;
  wire [T0_W-1:0] head_age_next;
  wire pop_next;
  wire pop_mismatch;

  assign due_age = cfg_latency_i - LEAD;
  assign due_t0 = timebase_ahead - {1'b0, due_age};
  assign head_valid_next = !flight_empty && !pop;
  assign head_age_next = timebase_ahead - head_t0_early;

  // An uncorrectable head leaves at once, so it can never block the queue
  assign pop_next = head_valid_next && (flight_entry[SUM_W+:T0_W] == due_t0 || flight_uncorr ||
      (head_valid && head_age_next >= {1'b0, due_age}));

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_pop (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (pop_next),
      .q_o       (pop),
      .mismatch_o(pop_mismatch)
  );

  // Decode the head and its age
  wire [ENTRY_W-1:0] head_entry;
  wire head_single_err;
  wire head_uncorr;
  wire [T0_W-1:0] head_t0;
  wire [SUM_W-1:0] head_summary;
  wire [T0_W-1:0] head_age;
  wire head_due;

  tk_secded_dec #(
      .DATA_W(ENTRY_W)
  ) u_head_dec (
      .code_i      (head_code_reg),
      .data_o      (head_entry),
      .single_err_o(head_single_err),
      .double_err_o(head_uncorr)
  );

  assign head_t0 = head_entry[SUM_W+:T0_W];
  assign head_summary = head_entry[SUM_W-1:0];
  assign head_age = head_age_next - 1'b1;
  assign head_due = head_age >= {1'b0, due_age};

  // Find the neural ticks overlapping [t0 - p, t0 + W - 1]
  wire [T0_W-1:0] first_cycle;
  wire [T0_W-1:0] last_cycle;
  wire [TICK_IDX_W-1:0] first_tick;
  wire [TICK_IDX_W-1:0] last_tick;
  wire [TICK_IDX_W-1:0] tick_span;

  assign first_cycle = head_t0 - `TK_SPIKE_OFFSET;
  assign last_cycle  = head_t0 + {{(T0_W - `TK_WIN_W) {1'b0}}, cfg_window_i} - 1'b1;
  assign first_tick  = first_cycle[`TK_TICK_W+:TICK_IDX_W];
  assign last_tick   = last_cycle[`TK_TICK_W+:TICK_IDX_W];
  assign tick_span   = last_tick - first_tick;

  // Read the neural ring in stage 1, triplicated like every stage after the
  // queue, because one flipped bit would change a decision
  wire s1_valid;
  wire s1_mismatch;
  wire [SUM_W-1:0] s1_summary;
  wire s1_uncorr;
  wire [TICK_IDX_W-1:0] s1_first;
  wire [SPAN_W-1:0] s1_span;
  wire s1_data_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_s1_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (pop),
      .q_o       (s1_valid),
      .mismatch_o(s1_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(SUM_W + 1 + TICK_IDX_W + SPAN_W)
  ) u_s1_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (pop),
      .d_i       ({head_summary, head_uncorr, first_tick, tick_span[SPAN_W-1:0]}),
      .q_o       ({s1_summary, s1_uncorr, s1_first, s1_span}),
      .mismatch_o(s1_data_mismatch)
  );

  wire [N_OUT-1:0] window_neural;
  wire [`TK_NNF_W-1:0] window_nn_flags;
  wire ring_mismatch;

  tk_trigger_neural #(
      .N_OUT(N_OUT)
  ) u_neural (
      .clk        (clk),
      .rst_n      (rst_n),
      .timebase_i (timebase_i),
      .nn_valid_i (nn_valid_i),
      .nn_spikes_i(nn_spikes_i),
      .nn_flags_i (nn_flags_i),
      .first_i    (s1_first),
      .span_i     (s1_span),
      .neural_o   (window_neural),
      .flags_o    (window_nn_flags),
      .mismatch_o (ring_mismatch)
  );

  // Assemble the condition vector in stage 2
  wire s2_valid;
  wire s2_mismatch;
  wire [`TK_SUM_W-1:0] s2_summary;
  wire [N_OUT-1:0] s2_neural;
  wire s2_uncorr;
  wire s2_data_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_s2_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (s1_valid),
      .q_o       (s2_valid),
      .mismatch_o(s2_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_SUM_W + N_OUT + 1)
  ) u_s2_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (s1_valid),
      .d_i       ({1'b0, window_nn_flags, s1_summary, window_neural, s1_uncorr}),
      .q_o       ({s2_summary, s2_neural, s2_uncorr}),
      .mismatch_o(s2_data_mismatch)
  );

  // Track deadtime, busy and dead cycles
  wire event_dead;
  wire deadtime_legal;
  wire deadtime_mismatch;

  tk_trigger_deadtime u_deadtime (
      .clk             (clk),
      .rst_n           (rst_n),
      .local_rst_i     (local_rst_i),
      .settle_i        (settle_i),
      .out_settle_i    (out_settle_i),
      .busy_i          (busy_i),
      .commit_inhibit_i(commit_inhibit_i),
      .unit_inhibit_i  (unit_inhibit_i),
      .msg_room_i      (msg_room_i),
      .accept_i        (trigger_accept_o),
      .cfg_deadtime_i  (cfg_deadtime_i),
      .event_dead_o    (event_dead),
      .cycle_dead_o    (cycle_dead_o),
      .legal_o         (deadtime_legal),
      .mismatch_o      (deadtime_mismatch)
  );

  // Run engines, prescale and class in stages 3 and 4
  wire engines_busy;
  wire engines_mismatch;

  tk_trigger_engines #(
      .N_ENG(N_ENG),
      .N_OUT(N_OUT)
  ) u_engines (
      .clk              (clk),
      .rst_n            (rst_n),
      .local_rst_i      (local_rst_i),
      .s2_valid_i       (s2_valid),
      .s2_summary_i     (s2_summary),
      .s2_neural_i      (s2_neural),
      .s2_uncorr_i      (s2_uncorr),
      .event_dead_i     (event_dead),
      .presc_pass_i     (presc_pass_i),
      .cfg_eng_enable_i (cfg_eng_enable_i),
      .cfg_eng_require_i(cfg_eng_require_i),
      .cfg_eng_forbid_i (cfg_eng_forbid_i),
      .cfg_policy_i     (cfg_policy_i),
      .trigger_accept_o (trigger_accept_o),
      .decide_stb_o     (decide_stb_o),
      .decide_class_o   (decide_class_o),
      .eng_fired_o      (eng_fired_o),
      .eng_passed_o     (eng_passed_o),
      .presc_step_o     (presc_step_o),
      .acc_stb_o        (acc_stb_o),
      .acc_summary_o    (acc_summary_o),
      .acc_neural_o     (acc_neural_o),
      .busy_o           (engines_busy),
      .mismatch_o       (engines_mismatch)
  );

  assign in_flight_o = push_valid || !flight_empty || s1_valid || s2_valid || engines_busy;

  // Report an uncorrectable entry as it leaves the queue
  wire flight_fault;
  wire flight_fault_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_flight_fault (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (head_valid && head_uncorr),
      .q_o       (flight_fault),
      .mismatch_o(flight_fault_mismatch)
  );

  assign flight_ecc_fault_o = flight_fault;

  // Beat while the time base moves, no good head is past its due cycle and
  // the deadtime count is in range. Waiting for events, for the due cycle
  // or through busy and deadtime are legal, so the unit beats every cycle.
  wire head_overdue;
  wire time_moves;
  wire beat;
  wire beat_mismatch;

  assign head_overdue = head_valid && !head_uncorr && head_due && (head_age != {1'b0, due_age});
  assign time_moves   = timebase_ahead == timebase_i[T0_W-1:0] + 1'b1;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_beat (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (time_moves && !head_overdue && deadtime_legal),
      .q_o       (beat),
      .mismatch_o(beat_mismatch)
  );

  assign heartbeat_o = beat;
  assign tmr_mismatch_o = push_mismatch | head_mismatch | head_t0_mismatch | timebase_mismatch |
      pop_mismatch | s1_mismatch | s1_data_mismatch | ring_mismatch | s2_mismatch |
      s2_data_mismatch | deadtime_mismatch | engines_mismatch | flight_fault_mismatch |
      beat_mismatch | flight_ptr_mismatch;

  // Count a corrected entry once, as it leaves the queue
  assign flight_corrected_o = pop && head_single_err;

  // Leave the queue level and the error flags to the bound checker
  wire unused_status = ^{
    evt_t0_i[`TK_TIMEBASE_W-1:T0_W],
    first_cycle[T0_W-1],
    first_cycle[`TK_TICK_W-1:0],
    last_cycle[T0_W-1],
    last_cycle[`TK_TICK_W-1:0],
    tick_span[TICK_IDX_W-1:SPAN_W],
    flight_full,
    flight_level,
    flight_single_err,
    flight_entry[SUM_W-1:0]
  };

endmodule
