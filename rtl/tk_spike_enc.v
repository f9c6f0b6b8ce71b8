// Spike encoder

`include "tk_defs.vh"

module tk_spike_enc #(
    parameter N_SPK = 256
) (
    input clk,
    input rst_n,
    input local_rst_i,
    input settle_i,
    input [N_SPK-1:0] spike_in_i,
    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input hold_i,
    input flush_i,
    output spk_valid_o,
    output [N_SPK-1:0] spk_vec_o,
    output spk_overflow_o,
    output spk_held_o,
    output [8:0] drop_count_o,
    output heartbeat_o,
    output tmr_mismatch_o
);

  localparam DROP_W = 9;
  localparam SW = `TK_TICK_W;
  localparam PW = 2;
  localparam GROUP = 16;
  localparam N_GROUPS = 16;
  localparam PAD_SPK = GROUP * N_GROUPS;
  localparam integer BEFORE_LAST = `TK_TICK - 2;
  localparam integer LAST = `TK_TICK - 1;
  localparam [SW-1:0] PHASE_BEFORE_LAST = BEFORE_LAST[SW-1:0];
  localparam [SW-1:0] PHASE_LAST = LAST[SW-1:0];
  localparam [PW:0] PEND_MAX = `TK_PEND_MAX;

  // Tick sequencer, triplicated. It runs on its own and is loaded from the time base only by a
  // local reset, so a sequencer that has left step with the time base stops the heartbeat and
  // marks its ticks held until the watchdog resets the unit.
  wire [SW-1:0] phase;
  wire [SW-1:0] phase_next = local_rst_i ? timebase_i[SW-1:0] + 1'b1 : phase + 1'b1;
  wire in_step = (phase == timebase_i[SW-1:0]);
  wire phase_mismatch;

  tk_tmr_reg #(
      .WIDTH(SW)
  ) u_phase (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase_next),
      .q_o       (phase),
      .mismatch_o(phase_mismatch)
  );

  // Last cycle of the tick, triplicated as part of the sequencer
  wire last_reg;
  wire last_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_last (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (phase == PHASE_BEFORE_LAST),
      .q_o       (last_reg),
      .mismatch_o(last_mismatch)
  );

  // Beat once a tick while in step
  reg heartbeat_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      heartbeat_reg <= 1'b0;
    end else begin
      heartbeat_reg <= (phase == PHASE_LAST) && in_step;
    end
  end

  // Detect rising edges
  reg [N_SPK-1:0] prev_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      prev_reg <= {N_SPK{1'b0}};
    end else begin
      prev_reg <= spike_in_i;
    end
  end

  wire [N_SPK-1:0] hit = spike_in_i & ~prev_reg;
  wire quiet = hold_i || flush_i || local_rst_i || settle_i;

  // Pending counts, one spike per tick and at most three waiting. The counts are a triplet,
  // because a flip of a high bit would act as two spikes or two drops.
  wire [PW*N_SPK-1:0] pend_reg;
  reg [PW*N_SPK-1:0] pend_next;
  wire pend_mismatch;
  reg [N_SPK-1:0] spike_now;
  reg [N_SPK-1:0] drop_now;
  reg [PW:0] level;
  integer i;

  always @* begin
    for (i = 0; i < N_SPK; i = i + 1) begin
      level = {1'b0, pend_reg[PW*i+:PW]} + {{PW{1'b0}}, hit[i]};
      spike_now[i] = last_reg && (level != {(PW + 1) {1'b0}}) && !quiet;
      level = level - {{PW{1'b0}}, spike_now[i]};
      drop_now[i] = (level > PEND_MAX) && !quiet;
      if (quiet) begin
        pend_next[PW*i+:PW] = {PW{1'b0}};
      end else if (drop_now[i]) begin
        pend_next[PW*i+:PW] = PEND_MAX[PW-1:0];
      end else begin
        pend_next[PW*i+:PW] = level[PW-1:0];
      end
    end
  end

  tk_tmr_reg #(
      .WIDTH(PW * N_SPK)
  ) u_pend (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (pend_next),
      .q_o       (pend_reg),
      .mismatch_o(pend_mismatch)
  );

  // Tick flags, triplicated, because an upset would flag a good tick
  wire any_drop = |drop_now;
  wire own_held = hold_i || local_rst_i || settle_i || !in_step;
  wire overflow_run_reg;
  wire held_run_reg;
  wire run_mismatch;

  tk_tmr_reg #(
      .WIDTH(2)
  ) u_run (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (last_reg ? 2'b00 : {overflow_run_reg || any_drop, held_run_reg || own_held}),
      .q_o       ({overflow_run_reg, held_run_reg}),
      .mismatch_o(run_mismatch)
  );

  // Hand S(k) over at cycle 16k + 16 and hold it for the tick
  wire valid_reg;
  reg [N_SPK-1:0] vec_reg;
  wire overflow_reg;
  wire held_reg;
  wire output_mismatch;

  always @(posedge clk) begin
    if (!rst_n) begin
      vec_reg <= {N_SPK{1'b0}};
    end else if (last_reg) begin
      vec_reg <= spike_now;
    end
  end

  tk_tmr_reg #(
      .WIDTH(3)
  ) u_output (
      .clk(clk),
      .rst_n(rst_n),
      .load_i(1'b1),
      .d_i({
        last_reg,
        last_reg ? {overflow_run_reg || any_drop, held_run_reg || own_held} :
            {overflow_reg, held_reg}
      }),
      .q_o({valid_reg, overflow_reg, held_reg}),
      .mismatch_o(output_mismatch)
  );

  // Count drops over three cycles. Each stage is a triplet, because one upset in any of them
  // would stay in SPIKE_OVERFLOW.
  localparam GROUP_SUM_W = 5;

  wire [PAD_SPK-1:0] drop_reg;
  wire [GROUP_SUM_W*N_GROUPS-1:0] group_reg;
  wire [DROP_W-1:0] drop_count_reg;
  wire [PAD_SPK-1:0] drop_pad;
  wire drop_mismatch;
  wire group_mismatch;
  wire count_mismatch;

  generate
    if (N_SPK < PAD_SPK) begin : g_pad
      assign drop_pad = {{(PAD_SPK - N_SPK) {1'b0}}, drop_now};
    end else begin : g_full
      assign drop_pad = drop_now;
    end
  endgenerate

  tk_tmr_reg #(
      .WIDTH(PAD_SPK)
  ) u_drop (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (drop_pad),
      .q_o       (drop_reg),
      .mismatch_o(drop_mismatch)
  );

  reg [1:0] pair_sum[0:7];
  reg [2:0] quad_sum[0:3];
  reg [3:0] oct_sum[0:1];
  reg [GROUP_SUM_W*N_GROUPS-1:0] group_sum;
  integer g;
  integer j;

  always @* begin
    for (g = 0; g < N_GROUPS; g = g + 1) begin
      for (j = 0; j < 8; j = j + 1) begin
        pair_sum[j] = {1'b0, drop_reg[GROUP*g+2*j]} + {1'b0, drop_reg[GROUP*g+2*j+1]};
      end
      for (j = 0; j < 4; j = j + 1) begin
        quad_sum[j] = {1'b0, pair_sum[2*j]} + {1'b0, pair_sum[2*j+1]};
      end
      for (j = 0; j < 2; j = j + 1) begin
        oct_sum[j] = {1'b0, quad_sum[2*j]} + {1'b0, quad_sum[2*j+1]};
      end
      group_sum[GROUP_SUM_W*g+:GROUP_SUM_W] = {1'b0, oct_sum[0]} + {1'b0, oct_sum[1]};
    end
  end

  tk_tmr_reg #(
      .WIDTH(GROUP_SUM_W * N_GROUPS)
  ) u_drop_groups (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (group_sum),
      .q_o       (group_reg),
      .mismatch_o(group_mismatch)
  );

  reg [5:0] group_pair[0:7];
  reg [6:0] group_quad[0:3];
  reg [7:0] group_oct[0:1];
  reg [DROP_W-1:0] total;

  always @* begin
    for (j = 0; j < 8; j = j + 1) begin
      group_pair[j] = {1'b0, group_reg[GROUP_SUM_W*(2*j)+:GROUP_SUM_W]} +
          {1'b0, group_reg[GROUP_SUM_W*(2*j+1)+:GROUP_SUM_W]};
    end
    for (j = 0; j < 4; j = j + 1) begin
      group_quad[j] = {1'b0, group_pair[2*j]} + {1'b0, group_pair[2*j+1]};
    end
    for (j = 0; j < 2; j = j + 1) begin
      group_oct[j] = {1'b0, group_quad[2*j]} + {1'b0, group_quad[2*j+1]};
    end
    total = {1'b0, group_oct[0]} + {1'b0, group_oct[1]};
  end

  tk_tmr_reg #(
      .WIDTH(DROP_W)
  ) u_drop_count (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (total),
      .q_o       (drop_count_reg),
      .mismatch_o(count_mismatch)
  );

  wire unused_timebase = &{1'b0, timebase_i[`TK_TIMEBASE_W-1:SW]};

  // Gather the triplet mismatches. The gathering register is a triplet
  // too, so an upset in it is counted once like any other.
  wire any_mismatch = phase_mismatch || last_mismatch || pend_mismatch || run_mismatch ||
      output_mismatch || drop_mismatch || group_mismatch || count_mismatch;
  wire tmr_mismatch_reg;
  wire own_mismatch;

  tk_tmr_reg #(
      .WIDTH(1)
  ) u_mismatch (
      .clk       (clk),
      .rst_n     (rst_n),
      .load_i    (1'b1),
      .d_i       (any_mismatch || own_mismatch),
      .q_o       (tmr_mismatch_reg),
      .mismatch_o(own_mismatch)
  );

  assign spk_valid_o = valid_reg;
  assign spk_vec_o = vec_reg;
  assign spk_overflow_o = overflow_reg;
  assign spk_held_o = held_reg;
  assign drop_count_o = drop_count_reg;
  assign heartbeat_o = heartbeat_reg;
  assign tmr_mismatch_o = tmr_mismatch_reg;

endmodule
