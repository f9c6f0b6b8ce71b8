// Tiaki-TRG trigger checker

`include "tk_defs.vh"

module tk_trigger_chk (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input nn_valid_i,
    input push_valid,
    input flight_full,
    input flight_empty,
    input pop,
    input head_valid,
    input head_uncorr,
    input [8:0] head_age,
    input [7:0] due_age,
    input decide_stb_o,
    input trigger_accept_o,
    input acc_stb_o,
    input [`TK_CLASS_W-1:0] decide_class_o,
    input [15:0] eng_fired_o,
    input [15:0] eng_passed_o,
    input [15:0] presc_step_o,
    input in_flight_o
);

  // In-flight queue never fills and is never popped empty
  a_flight_never_full :
  assert property (@(posedge clk) disable iff (!rst_n) !(push_valid && flight_full));
  a_flight_pop_nonempty :
  assert property (@(posedge clk) disable iff (!rst_n) pop |-> !flight_empty);

  // A readable head leaves exactly on its due cycle
  a_head_on_time :
  assert property (@(posedge clk) disable iff (!rst_n) pop && !head_uncorr |-> head_age == {1'b0, due_age});
  a_head_not_late :
  assert property (@(posedge clk) disable iff (!rst_n) head_valid && !head_uncorr |-> head_age <= {1'b0, due_age});

  // Decisions are at least two cycles apart
  a_decide_spacing :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stb_o |=> !decide_stb_o);

  // Strobes and class agree
  a_class_range :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stb_o |-> decide_class_o < `TK_N_CLASSES);
  a_accept_class :
  assert property (@(posedge clk) disable iff (!rst_n)
      trigger_accept_o == (decide_stb_o && decide_class_o == `TK_CLASS_ACCEPTED));
  a_acc_stb :
  assert property (@(posedge clk) disable iff (!rst_n) acc_stb_o == trigger_accept_o);

  // Engine bits only with a counted decision
  a_passed_fired :
  assert property (@(posedge clk) disable iff (!rst_n) (eng_passed_o & ~eng_fired_o) == 16'h0000);
  a_step_fired :
  assert property (@(posedge clk) disable iff (!rst_n) presc_step_o == eng_fired_o);
  a_engines_decided :
  assert property (@(posedge clk) disable iff (!rst_n)
      eng_fired_o != 16'h0000 |-> decide_stb_o && decide_class_o != `TK_CLASS_DEAD);
  a_no_engine :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_stb_o && decide_class_o == `TK_CLASS_NO_ENGINE |-> eng_fired_o == 16'h0000);
  a_prescaled :
  assert property (@(posedge clk) disable iff (!rst_n)
      decide_stb_o && decide_class_o == `TK_CLASS_PRESCALED |-> eng_fired_o != 16'h0000 && eng_passed_o == 16'h0000);

  // A decision is always covered by the in-flight flag
  a_decide_in_flight :
  assert property (@(posedge clk) disable iff (!rst_n) decide_stb_o |-> in_flight_o);

  // Neural outputs arrive only at their tick phase
  a_nn_phase :
  assert property (@(posedge clk) disable iff (!rst_n)
      nn_valid_i |-> timebase_i[`TK_TICK_W-1:0] == (`TK_NN_DELAY % `TK_TICK));

endmodule

bind tk_trigger tk_trigger_chk u_tk_trigger_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .timebase_i      (timebase_i),
    .nn_valid_i      (nn_valid_i),
    .push_valid      (push_valid),
    .flight_full     (flight_full),
    .flight_empty    (flight_empty),
    .pop             (pop),
    .head_valid      (head_valid),
    .head_uncorr     (head_uncorr),
    .head_age        (head_age),
    .due_age         (due_age),
    .decide_stb_o    (decide_stb_o),
    .trigger_accept_o(trigger_accept_o),
    .acc_stb_o       (acc_stb_o),
    .decide_class_o  (decide_class_o),
    .eng_fired_o     (16'(eng_fired_o)),
    .eng_passed_o    (16'(eng_passed_o)),
    .presc_step_o    (16'(presc_step_o)),
    .in_flight_o     (in_flight_o)
);
