// Trigger proof harness

`include "tk_defs.vh"

module trigger_harness #(
    parameter N_ENG = `TK_N_ENG,
    parameter N_OUT = `TK_N_OUT,
    parameter FLIGHT_DEPTH = `TK_FLIGHT_DEPTH,
    parameter LATENCY_MIN = `TK_LAT_MIN,
    parameter LATENCY_MAX = `TK_LAT_MAX,
    parameter [`TK_WIN_W-1:0] WINDOW_MIN = 6'd1,
    parameter [`TK_WIN_W-1:0] WINDOW_MAX = `TK_WIN_MAX,
    parameter PART = 2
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
    input [`TK_DEADTIME_W-1:0] deadtime,
    input [`TK_TIMEBASE_W-1:0] probe
);

  `include "tk_secded_width.vh"

  // Queue and t0 widths as the trigger derives them
  localparam AGE_W = $clog2(LATENCY_MAX + 1) + 1;
  localparam T0_W = AGE_W > `TK_TICK_W + 4 ? AGE_W : `TK_TICK_W + 4;
  localparam SUM_W = `TK_FE_SUM_W;
  localparam ENTRY_W = T0_W + SUM_W;
  localparam CODE_W = ENTRY_W + tk_secded_chk_w(ENTRY_W);
  localparam DEPTH = FLIGHT_DEPTH;
  localparam PTR_W = $clog2(DEPTH);
  localparam LEVEL_W = $clog2(DEPTH + 1);
  localparam SUM10_W = 10;
  localparam GAP_W = 7;
  localparam GAP_MAX = 7'd127;
  localparam [`TK_LAT_W-1:0] LEAD = 8'd4;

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

  wire [T0_W-1:0] now = timebase_reg[T0_W-1:0];
  wire [T0_W-1:0] probe_t0 = probe[T0_W-1:0];

  // Hold the configuration and the probe after the first cycle
  reg [`TK_LAT_W-1:0] latency_reg;
  reg [`TK_WIN_W-1:0] window_reg;
  reg [N_ENG-1:0] eng_enable_reg;
  reg [N_ENG*`TK_COND_W-1:0] eng_require_reg;
  reg [N_ENG*`TK_COND_W-1:0] eng_forbid_reg;
  reg [`TK_FLAG_W-1:0] policy_reg;
  reg [`TK_DEADTIME_W-1:0] deadtime_reg;
  reg [`TK_TIMEBASE_W-1:0] probe_reg;

  always @(posedge clk) begin
    latency_reg <= latency;
    window_reg <= window;
    eng_enable_reg <= eng_enable;
    eng_require_reg <= eng_require;
    eng_forbid_reg <= eng_forbid;
    policy_reg <= policy;
    deadtime_reg <= deadtime;
    probe_reg <= probe;
  end

  always @(*) begin
    assume (latency >= LATENCY_MIN[`TK_LAT_W-1:0] && latency <= LATENCY_MAX[`TK_LAT_W-1:0]);
    assume (window >= WINDOW_MIN && window <= WINDOW_MAX);
    if (!first_reg) begin
      assume (latency == latency_reg);
      assume (window == window_reg);
      assume (eng_enable == eng_enable_reg);
      assume (eng_require == eng_require_reg);
      assume (eng_forbid == eng_forbid_reg);
      assume (policy == policy_reg);
      assume (deadtime == deadtime_reg);
      assume (probe == probe_reg);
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

  // Keep the local reset inside its settle time
  always @(*) begin
    if (local_rst) assume (settle);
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
  wire heartbeat;
  wire tmr_mismatch;

  tk_trigger #(
      .N_ENG       (N_ENG),
      .N_OUT       (N_OUT),
      .FLIGHT_DEPTH(FLIGHT_DEPTH),
      .LATENCY_MIN (LATENCY_MIN),
      .LATENCY_MAX (LATENCY_MAX)
  ) u_dut (
      .clk              (clk),
      .rst_n            (rst_n),
      .local_rst_i      (local_rst),
      .settle_i         (settle),
      .out_settle_i     (out_settle),
      .timebase_i       (timebase_reg),
      .busy_i           (busy),
      .commit_inhibit_i (commit_inhibit),
      .unit_inhibit_i   (unit_inhibit),
      .msg_room_i       (msg_room),
      .evt_valid_i      (evt_valid),
      .evt_t0_i         (evt_t0),
      .evt_summary_i    (evt_summary),
      .nn_valid_i       (nn_valid),
      .nn_spikes_i      (nn_spikes),
      .nn_flags_i       (nn_flags),
      .presc_pass_i     (presc_pass),
      .cfg_latency_i    (latency),
      .cfg_window_i     (window),
      .cfg_eng_enable_i (eng_enable),
      .cfg_eng_require_i(eng_require),
      .cfg_eng_forbid_i (eng_forbid),
      .cfg_policy_i     (policy),
      .cfg_deadtime_i   (deadtime),
      .trigger_accept_o (trigger_accept),
      .decide_stb_o     (decide_stb),
      .decide_class_o   (decide_class),
      .eng_fired_o      (eng_fired),
      .eng_passed_o     (eng_passed),
      .presc_step_o     (presc_step),
      .acc_stb_o        (acc_stb),
      .acc_summary_o    (acc_summary),
      .acc_neural_o     (acc_neural),
      .cycle_dead_o     (cycle_dead),
      .in_flight_o      (in_flight),
      .heartbeat_o      (heartbeat),
      .tmr_mismatch_o   (tmr_mismatch)
  );

  // Queue state seen through the voted pointers
  wire [PTR_W-1:0] wr_ptr = u_dut.u_flight.wr_ptr;
  wire [PTR_W-1:0] rd_ptr = u_dut.u_flight.rd_ptr;
  wire [LEVEL_W-1:0] level = u_dut.u_flight.level;
  wire head_valid = u_dut.head_valid;
  wire push_valid = u_dut.push_valid;
  wire [CODE_W-1:0] push_code = u_dut.push_code_reg;
  wire [CODE_W-1:0] head_code = u_dut.head_code_reg;
  wire [CODE_W-1:0] head_slot_code = u_dut.u_flight.mem[rd_ptr];
  wire [T0_W-1:0] push_t0 = push_code[SUM_W+:T0_W];
  wire [T0_W-1:0] head_slot_age = now - head_slot_code[SUM_W+:T0_W];

  wire [SUM10_W-1:0] window_wide = {{(SUM10_W - `TK_WIN_W) {1'b0}}, window};
  wire [SUM10_W-1:0] gap_wide = {{(SUM10_W - GAP_W) {1'b0}}, gap_reg};
  wire [`TK_LAT_W-1:0] due_lat = latency - LEAD;
  wire [T0_W-1:0] due_age = {{(T0_W - `TK_LAT_W) {1'b0}}, due_lat};
  wire [T0_W-1:0] window_t0 = {{(T0_W - `TK_WIN_W) {1'b0}}, window};

  // Age of the youngest possible entry, from the cycles since the last event
  wire [SUM10_W-1:0] tail_floor = window_wide + gap_wide + (push_valid ? window_wide + 1'b1 : 0);

  // Code words that enter, sit in and leave the queue
  wire [CODE_W-1:0] push_code_good;
  wire [CODE_W-1:0] head_code_good;

  tk_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_push_enc (
      .data_i(push_code[ENTRY_W-1:0]),
      .code_o(push_code_good)
  );

  tk_secded_enc #(
      .DATA_W(ENTRY_W)
  ) u_head_enc (
      .data_i(head_code[ENTRY_W-1:0]),
      .code_o(head_code_good)
  );

  // Follow the queue slot by slot: which slots are used, and how many entries lie behind
  // each. Keeping these in the harness gives every slot fact a neighbour or a constant to
  // refer to, instead of pointer arithmetic per slot, which the solvers handle poorly.
  wire do_push = u_dut.u_flight.do_push;
  wire do_pop = u_dut.u_flight.do_pop;
  wire [PTR_W-1:0] tail_ptr = wr_ptr - 1'b1;
  reg [DEPTH-1:0] used_reg;
  reg [DEPTH*PTR_W-1:0] behind_reg;

  wire [DEPTH-1:0] slot_code_ok;
  wire [DEPTH-1:0] slot_link_ok;
  wire [DEPTH-1:0] slot_age_ok;
  wire [DEPTH*T0_W-1:0] slot_age;
  wire [DEPTH-1:0] slot_probe;

  genvar i;
  generate
    for (i = 0; i < DEPTH; i = i + 1) begin : g_slot
      localparam [PTR_W-1:0] INDEX = i;
      localparam NEXT = (i + 1) % DEPTH;
      localparam PREVIOUS = (i + DEPTH - 1) % DEPTH;
      wire [CODE_W-1:0] code = u_dut.u_flight.mem[i];
      wire [CODE_W-1:0] code_good;
      wire used = used_reg[i];
      wire [PTR_W-1:0] behind = behind_reg[i*PTR_W+:PTR_W];
      wire is_tail = tail_ptr == INDEX;
      wire is_head = rd_ptr == INDEX;
      wire [T0_W-1:0] t0 = code[SUM_W+:T0_W];
      wire [T0_W-1:0] age = now - t0;
      wire [SUM10_W-1:0] age_wide = {{(SUM10_W - T0_W) {1'b0}}, age};
      wire [SUM10_W-1:0] spacing_floor = tail_floor + {{(SUM10_W - PTR_W - 1) {1'b0}}, behind, 1'b0};

      always @(posedge clk) begin
        if (!rst_n) begin
          used_reg[i] <= 1'b0;
          behind_reg[i*PTR_W+:PTR_W] <= 0;
        end else begin
          if (do_push && wr_ptr == INDEX) used_reg[i] <= 1'b1;
          else if (do_pop && is_head) used_reg[i] <= 1'b0;

          if (do_push && wr_ptr == INDEX) behind_reg[i*PTR_W+:PTR_W] <= 0;
          else if (do_push) behind_reg[i*PTR_W+:PTR_W] <= behind + 1'b1;
        end
      end

      tk_secded_enc #(
          .DATA_W(ENTRY_W)
      ) u_enc (
          .data_i(code[ENTRY_W-1:0]),
          .code_o(code_good)
      );

      // Used slots run from the head to the tail without a gap, one entry less behind each
      assign slot_link_ok[i] = !used || ((is_tail ? behind == 0 :
          used_reg[NEXT] && behind_reg[NEXT*PTR_W+:PTR_W] == behind - 1'b1) &&
          (is_head || used_reg[PREVIOUS]));
      assign slot_code_ok[i] = !used || code == code_good;
      assign slot_age[i*T0_W+:T0_W] = age;
      assign slot_probe[i] = used && t0 == probe_t0;
    end

    // Each entry is young enough, not overdue, older than the next by the event spacing, and
    // older than the youngest possible entry by two cycles per entry behind it
    for (i = 0; i < DEPTH; i = i + 1) begin : g_slot_age
      localparam NEXT = (i + 1) % DEPTH;
      wire [T0_W-1:0] age = slot_age[i*T0_W+:T0_W];
      wire [T0_W-1:0] next_age = slot_age[NEXT*T0_W+:T0_W];

      assign slot_age_ok[i] = !used_reg[i] || (age >= window_t0 + 2'd2 && age <= due_age &&
          g_slot[i].age_wide >= g_slot[i].spacing_floor &&
          (g_slot[i].is_tail || age >= next_age + window_t0 + 1'b1));
    end
  endgenerate

  wire [PTR_W-1:0] head_behind = behind_reg[rd_ptr*PTR_W+:PTR_W];

  // Pointer and decoder facts: the pointers and level agree, and the decoders pass the
  // head words unchanged
  wire [8:0] flight_ok = {
    level[PTR_W-1:0] == wr_ptr - rd_ptr,
    level <= DEPTH,
    used_reg[rd_ptr] == (level != 0),
    !used_reg[wr_ptr] || level == DEPTH,
    level == 0 || {1'b0, head_behind} == level - 1'b1,
    &slot_link_ok,
    !head_valid || u_dut.head_t0_early == head_code[SUM_W+:T0_W],
    level == 0 || (!u_dut.flight_single_err && !u_dut.flight_uncorr &&
        u_dut.flight_entry == head_slot_code[ENTRY_W-1:0]),
    !head_valid || (!u_dut.head_single_err && !u_dut.head_uncorr &&
        u_dut.head_entry == head_code[ENTRY_W-1:0])
  };

  // Code facts: every word in or beside the queue is a code word
  wire [3:0] code_ok = {
    &flight_ok,
    !push_valid || push_code == push_code_good,
    &slot_code_ok,
    !head_valid || head_code == head_code_good
  };

  // Queue facts: entries are ordered and spaced in age, the head register follows the head
  // slot, the registered pop is the due check of the head, and the queue is never full
  wire [8:0] queue_ok = {
    !u_dut.flight_full,
    u_dut.timebase_ahead == now + 1'b1,
    u_dut.pop == (head_valid && (u_dut.head_due || u_dut.head_uncorr)),
    !push_valid || gap_reg == 1,
    !push_valid || now - push_t0 == window_t0 + 1'b1,
    &slot_age_ok,
    !head_valid || level != 0,
    !head_valid || u_dut.head_t0_early == head_slot_code[SUM_W+:T0_W],
    head_valid || level == 0 || head_slot_age < due_age
  };

  // Prove the facts of this part, and take those of the earlier parts as shown. The later
  // parts need only the pointer and decoder facts, which keeps the code words out of them.
  // Part 3 checks every fact, for simulation and bounded runs.
  generate
    if (PART == 0 || PART == 3) begin : g_code
      always @(*) begin
        if (rst_n) a_code : assert final (&code_ok);
      end
    end else begin : g_flight_given
      always @(*) begin
        if (rst_n) assume final (&flight_ok);
      end
    end

    if (PART == 1 || PART == 3) begin : g_queue
      always @(*) begin
        if (rst_n) a_queue : assert final (&queue_ok);
      end
    end else if (PART == 2) begin : g_queue_given
      always @(*) begin
        if (rst_n) assume final (&queue_ok);
      end
    end
  endgenerate

  // Follow one event, the one with t0 equal to the probe
  generate
    if (PART >= 2) begin : g_decision
      reg seen_reg;
      wire [T0_W-1:0] probe_age = now - probe_t0;
      wire [T0_W-1:0] latency_t0 = {{(T0_W - `TK_LAT_W) {1'b0}}, latency};

      always @(posedge clk) begin
        if (!rst_n) seen_reg <= 1'b0;
        else if (evt_valid && evt_t0[T0_W-1:0] == probe_t0) seen_reg <= 1'b1;
        else if (probe_age == latency_t0) seen_reg <= 1'b0;
      end

      // Decide at t0 + L exactly when an event opened at t0. The probe is free, so this
      // covers every cycle.
      always @(*) begin
        if (rst_n)
          a_decide_on_time : assert final (probe_age != latency_t0 || decide_stb == seen_reg);
      end

      // Place the followed event in the pipeline
      always @(*) begin
        if (rst_n) begin
          a_seen_age :
          assert final (!seen_reg || (probe_age > window_t0 && probe_age <= latency_t0));
          a_seen_push :
          assert final (probe_age != window_t0 + 1'b1 || seen_reg == (push_valid && push_t0 == probe_t0));
          a_seen_slot : assert final (slot_probe == 0 || seen_reg);
          a_seen_queued :
          assert final (!seen_reg || probe_age <= window_t0 + 1'b1 || probe_age > due_age ||
              slot_probe != 0);
          a_seen_s1 : assert final (probe_age != due_age + 1'b1 || u_dut.s1_valid == seen_reg);
          a_seen_s2 : assert final (probe_age != due_age + 2'd2 || u_dut.s2_valid == seen_reg);
          a_seen_s3 :
          assert final (probe_age != due_age + 2'd3 || u_dut.u_engines.s3_valid == seen_reg);
        end
      end
    end
  endgenerate

endmodule
