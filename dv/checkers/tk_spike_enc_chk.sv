// Spike encoder checker

`include "tk_defs.vh"

module tk_spike_enc_chk #(
    parameter N_SPK = 256
) (
    input clk,
    input rst_n,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input hold_i,
    input flush_i,
    input local_rst_i,
    input settle_i,
    input last_reg,
    input [N_SPK-1:0] drop_now,
    input [N_SPK-1:0] spike_now,
    input spk_valid_o,
    input [N_SPK-1:0] spk_vec_o,
    input [8:0] drop_count_o,
    input in_step
);

  // Phase checks hold only while the tick sequencer is in step with the time base
  reg [1:0] step_hist;
  always @(posedge clk) step_hist <= {step_hist[0], in_step};
  wire steady = in_step && (&step_hist);

  // Hand-over only at the first cycle of a tick
  a_valid_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      spk_valid_o |-> timebase_i[`TK_TICK_W-1:0] == {`TK_TICK_W{1'b0}});
  a_valid_every_tick :
  assert property (@(posedge clk) disable iff (!rst_n || !steady) $past(
      rst_n
  ) && timebase_i[`TK_TICK_W-1:0] == {`TK_TICK_W{1'b0}} |-> spk_valid_o);
  a_last_phase :
  assert property (@(posedge clk) disable iff (!rst_n || !steady)
      last_reg |-> timebase_i[`TK_TICK_W-1:0] == {`TK_TICK_W{1'b1}});

  // Quiet cycles neither drop nor spike
  a_quiet_no_drop :
  assert property (@(posedge clk) disable iff (!rst_n)
      hold_i || flush_i || local_rst_i || settle_i |-> drop_now == {N_SPK{1'b0}} && spike_now == {N_SPK{1'b0}});
  a_held_vector_zero :
  assert property (@(posedge clk) disable iff (!rst_n)
      last_reg && hold_i |=> spk_vec_o == {N_SPK{1'b0}});

  // Spikes only on the last cycle
  a_spike_last :
  assert property (@(posedge clk) disable iff (!rst_n) !last_reg |-> spike_now == {N_SPK{1'b0}});

  // Drop count within the input count
  a_drop_range :
  assert property (@(posedge clk) disable iff (!rst_n) drop_count_o <= N_SPK);

  // Count the drops of every cycle three cycles later
  reg  [1:0] run_age;
  wire [8:0] drop_now_count = 9'($countones(drop_now));

  always @(posedge clk) begin
    if (!rst_n) run_age <= 2'd0;
    else if (run_age != 2'd3) run_age <= run_age + 2'd1;
  end

  a_drop_count :
  assert property (@(posedge clk) disable iff (!rst_n || run_age != 2'd3) drop_count_o == $past(
      drop_now_count, 3
  ));

endmodule

bind tk_spike_enc tk_spike_enc_chk #(
    .N_SPK(N_SPK)
) u_tk_spike_enc_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .timebase_i  (timebase_i),
    .hold_i      (hold_i),
    .flush_i     (flush_i),
    .local_rst_i (local_rst_i),
    .settle_i    (settle_i),
    .last_reg    (last_reg),
    .drop_now    (drop_now),
    .spike_now   (spike_now),
    .spk_valid_o (spk_valid_o),
    .spk_vec_o   (spk_vec_o),
    .drop_count_o(drop_count_o),
    .in_step     (in_step)
);
