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
    output reg [N_ENG-1:0] eng_fired_o,
    output reg [N_ENG-1:0] eng_passed_o,
    output reg [N_ENG-1:0] presc_step_o,
    output acc_stb_o,
    output reg [`TK_SUM_W-1:0] acc_summary_o,
    output reg [N_OUT-1:0] acc_neural_o,
    output busy_o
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

  // Register stage 3
  wire s3_valid;
  wire s3_mismatch;
  reg [N_ENG-1:0] s3_fired_reg;
  reg s3_degraded_reg;
  reg s3_uncorr_reg;
  reg [`TK_SUM_W-1:0] s3_summary_reg;
  reg [N_OUT-1:0] s3_neural_reg;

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

  always @(posedge clk) begin
    if (!rst_n || local_rst_i) begin
      s3_fired_reg    <= {N_ENG{1'b0}};
      s3_degraded_reg <= 1'b0;
    end else if (s2_valid_i) begin
      s3_fired_reg    <= fired;
      s3_degraded_reg <= degraded;
    end
  end

  always @(posedge clk) begin
    if (!rst_n) begin
      s3_uncorr_reg  <= 1'b0;
      s3_summary_reg <= {`TK_SUM_W{1'b0}};
      s3_neural_reg  <= {N_OUT{1'b0}};
    end else if (s2_valid_i) begin
      s3_uncorr_reg  <= s2_uncorr_i;
      s3_summary_reg <= s2_summary_i;
      s3_neural_reg  <= s2_neural_i;
    end
  end

  // Classify the decision
  wire [N_ENG-1:0] passed;
  wire dead;
  reg [`TK_CLASS_W-1:0] decision_class;

  assign passed = s3_fired_reg & presc_pass_i;
  assign dead   = event_dead_i || s3_uncorr_reg;

  always @(*) begin
    if (dead) begin
      decision_class = `TK_CLASS_DEAD;
    end else if (s3_fired_reg == {N_ENG{1'b0}}) begin
      decision_class = `TK_CLASS_NO_ENGINE;
    end else if (passed == {N_ENG{1'b0}}) begin
      decision_class = `TK_CLASS_PRESCALED;
    end else if (s3_degraded_reg) begin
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

  // Register the engine bits and the accepted event's vectors
  wire counted;

  assign counted = s3_valid && !dead;

  always @(posedge clk) begin
    if (!rst_n) begin
      eng_fired_o   <= {N_ENG{1'b0}};
      eng_passed_o  <= {N_ENG{1'b0}};
      presc_step_o  <= {N_ENG{1'b0}};
      acc_summary_o <= {`TK_SUM_W{1'b0}};
      acc_neural_o  <= {N_OUT{1'b0}};
    end else begin
      eng_fired_o  <= counted ? s3_fired_reg : {N_ENG{1'b0}};
      eng_passed_o <= counted ? passed : {N_ENG{1'b0}};
      presc_step_o <= counted ? s3_fired_reg : {N_ENG{1'b0}};
      if (s3_valid) begin
        acc_summary_o <= s3_summary_reg;
        acc_neural_o  <= s3_neural_reg;
      end
    end
  end

  assign busy_o = s3_valid || decide_stb_o;

  wire unused_mismatch = ^{s3_mismatch, decision_mismatch};

endmodule
