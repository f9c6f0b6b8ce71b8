// Tiaki-TRG trigger engines and decision class

`include "tk_defs.vh"

module tk_trigger_engines #(
    parameter N_ENG = `TK_N_ENG,
    parameter N_OUT = `TK_N_OUT
) (
    input clk,
    input rst_n,
    input local_rst_i,

    input s2_valid_i,
    input [`TK_SUM_W-1:0] s2_summary_i,
    input [N_OUT-1:0] s2_neural_i,
    input s2_uncorr_i,

    input event_dead_i,
    input [N_ENG-1:0] presc_pass_i,

    input [N_ENG-1:0] cfg_eng_enable_i,
    input [N_ENG*`TK_COND_W-1:0] cfg_eng_require_i,
    input [N_ENG*`TK_COND_W-1:0] cfg_eng_forbid_i,
    input [`TK_FLAG_W-1:0] cfg_policy_i,

    output trigger_accept_o,
    output decide_stb_o,
    output [`TK_CLASS_W-1:0] decide_class_o,
    output [N_ENG-1:0] eng_fired_o,
    output [N_ENG-1:0] eng_passed_o,
    output [N_ENG-1:0] presc_step_o,
    output acc_stb_o,
    output [`TK_SUM_W-1:0] acc_summary_o,
    output [N_OUT-1:0] acc_neural_o,
    output busy_o,
    output mismatch_o
);

  localparam COND_W = `TK_COND_W;
  localparam NEURAL_W = COND_W - `TK_COND_NEURAL_BASE;

  // Build the condition vector, summary below and neural outputs above
  wire [  COND_W-1:0] condition;
  wire [NEURAL_W-1:0] neural_field;

  generate
    if (N_OUT < NEURAL_W) begin : g_neural_pad
      assign neural_field = {{(NEURAL_W - N_OUT) {1'b0}}, s2_neural_i};
    end else begin : g_neural_full
      assign neural_field = s2_neural_i[NEURAL_W-1:0];
    end
  endgenerate

  assign condition = {neural_field, s2_summary_i};

  // Evaluate every engine
  reg [N_ENG-1:0] fired;
  integer engine;

  always @(*) begin
    for (engine = 0; engine < N_ENG; engine = engine + 1) begin
      fired[engine] = cfg_eng_enable_i[engine] &&
          ((condition & cfg_eng_require_i[engine*COND_W+:COND_W]) == cfg_eng_require_i[engine*COND_W+:COND_W]) &&
          ((condition & cfg_eng_forbid_i[engine*COND_W+:COND_W]) == {COND_W{1'b0}});
    end
  end

  wire degraded;

  assign degraded = |(s2_summary_i[`TK_SUM_FLAG_BASE+:`TK_FLAG_W] & cfg_policy_i);

  // Register stage 3, triplicated, because one flipped bit would change a decision
  wire s3_valid;
  wire s3_mismatch;
  wire [N_ENG-1:0] s3_fired;
  wire s3_degraded;
  wire s3_uncorr;
  wire [`TK_SUM_W-1:0] s3_summary;
  wire [N_OUT-1:0] s3_neural;
  wire s3_engine_mismatch;
  wire s3_data_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_s3_valid (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (s2_valid_i),
      .q_o       (s3_valid),
      .mismatch_o(s3_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(N_ENG + 1)
  ) u_s3_engines (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (s2_valid_i || local_rst_i),
      .d_i       (local_rst_i ? {(N_ENG + 1) {1'b0}} : {fired, degraded}),
      .q_o       ({s3_fired, s3_degraded}),
      .mismatch_o(s3_engine_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(1 + `TK_SUM_W + N_OUT)
  ) u_s3_data (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (s2_valid_i),
      .d_i       ({s2_uncorr_i, s2_summary_i, s2_neural_i}),
      .q_o       ({s3_uncorr, s3_summary, s3_neural}),
      .mismatch_o(s3_data_mismatch)
  );

  // Classify the decision
  wire [N_ENG-1:0] passed;
  wire dead;
  reg [`TK_CLASS_W-1:0] decision_class;

  assign passed = s3_fired & presc_pass_i;
  assign dead   = event_dead_i || s3_uncorr;

  always @(*) begin
    if (dead) begin
      decision_class = `TK_CLASS_DEAD;
    end else if (s3_fired == {N_ENG{1'b0}}) begin
      decision_class = `TK_CLASS_NO_ENGINE;
    end else if (passed == {N_ENG{1'b0}}) begin
      decision_class = `TK_CLASS_PRESCALED;
    end else if (s3_degraded) begin
      decision_class = `TK_CLASS_POLICY;
    end else begin
      decision_class = `TK_CLASS_ACCEPTED;
    end
  end

  // Register the decision strobes and class, triplicated
  wire accept_next;
  wire decision_mismatch;

  assign accept_next = s3_valid && (decision_class == `TK_CLASS_ACCEPTED);

  tk_tmr_reg #(
      .WIDTH(`TK_CLASS_W + 2)
  ) u_decision (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({s3_valid, accept_next, s3_valid ? decision_class : `TK_CLASS_ACCEPTED}),
      .q_o       ({decide_stb_o, trigger_accept_o, decide_class_o}),
      .mismatch_o(decision_mismatch)
  );

  assign acc_stb_o = trigger_accept_o;

  // Register the engine bits and the accepted event's vectors, triplicated,
  // because the prescalers and the message take them
  wire counted;
  wire [N_ENG-1:0] counted_fired;
  wire engine_out_mismatch;
  wire vector_out_mismatch;

  assign counted = s3_valid && !dead;
  assign counted_fired = counted ? s3_fired : {N_ENG{1'b0}};

  tk_tmr_reg #(
      .WIDTH(3 * N_ENG)
  ) u_engine_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       ({counted_fired, counted ? passed : {N_ENG{1'b0}}, counted_fired}),
      .q_o       ({eng_fired_o, eng_passed_o, presc_step_o}),
      .mismatch_o(engine_out_mismatch)
  );

  tk_tmr_reg #(
      .WIDTH(`TK_SUM_W + N_OUT)
  ) u_vector_out (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (s3_valid),
      .d_i       ({s3_summary, s3_neural}),
      .q_o       ({acc_summary_o, acc_neural_o}),
      .mismatch_o(vector_out_mismatch)
  );

  assign busy_o = s3_valid || decide_stb_o;

  assign mismatch_o = s3_mismatch || s3_engine_mismatch || s3_data_mismatch || decision_mismatch ||
      engine_out_mismatch || vector_out_mismatch;

endmodule
