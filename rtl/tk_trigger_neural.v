// Tiaki-TRG neural tick ring

`include "tk_defs.vh"

module tk_trigger_neural #(
    parameter N_OUT = `TK_N_OUT
) (
    input clk,
    input rst_n,

    input [`TK_TIMEBASE_W-1:0] timebase_i,
    input nn_valid_i,
    input [N_OUT-1:0] nn_spikes_i,
    input [`TK_NNF_W-1:0] nn_flags_i,

    input [3:0] first_i,
    input [1:0] span_i,
    output reg [N_OUT-1:0] neural_o,
    output reg [`TK_NNF_W-1:0] flags_o,
    output mismatch_o
);

  localparam SLOTS = 16;
  localparam IDX_W = 4;
  localparam SLOT_W = N_OUT + `TK_NNF_W;
  localparam integer OUT_PHASE = `TK_NN_DELAY % `TK_TICK;
  localparam integer OUT_TICKS = `TK_NN_DELAY / `TK_TICK;
  localparam [SLOT_W-1:0] MISSING = {{(SLOT_W - 1) {1'b0}}, 1'b1} << (N_OUT + `TK_NNF_HELD);

  // Write every tick's slot at its output cycle, and flag a tick that never came as held
  wire out_cycle;
  wire [IDX_W-1:0] out_slot;
  wire [SLOT_W-1:0] out_word;

  assign out_cycle = timebase_i[`TK_TICK_W-1:0] == OUT_PHASE[`TK_TICK_W-1:0];
  assign out_slot  = timebase_i[`TK_TICK_W+:IDX_W] - OUT_TICKS[IDX_W-1:0];
  assign out_word  = nn_valid_i ? {nn_flags_i, nn_spikes_i} : MISSING;

  // Hold the slots triplicated, because one flipped bit would change a decision
  wire [SLOTS*SLOT_W-1:0] ring;
  wire [SLOTS-1:0] slot_mismatch;

  genvar index;
  generate
    for (index = 0; index < SLOTS; index = index + 1) begin : g_slot
      localparam [IDX_W-1:0] SLOT_INDEX = index;

      tk_tmr_reg #(
          .WIDTH      (SLOT_W),
          .RESET_VALUE(MISSING)
      ) u_slot (
          .clk       (clk),
          .rst_n     (rst_n),
          .load_i    (out_cycle && out_slot == SLOT_INDEX),
          .d_i       (out_word),
          .q_o       (ring[index*SLOT_W+:SLOT_W]),
          .mismatch_o(slot_mismatch[index])
      );
    end
  endgenerate

  assign mismatch_o = |slot_mismatch;

  // OR the slots from first_i through first_i + span_i
  reg [IDX_W-1:0] offset;
  reg [SLOT_W-1:0] window_word;
  integer slot;

  always @(*) begin
    window_word = {SLOT_W{1'b0}};
    for (slot = 0; slot < SLOTS; slot = slot + 1) begin
      offset = slot[IDX_W-1:0] - first_i;
      if (offset <= {2'b00, span_i}) begin
        window_word = window_word | ring[slot*SLOT_W+:SLOT_W];
      end
    end
    neural_o = window_word[N_OUT-1:0];
    flags_o  = window_word[N_OUT+:`TK_NNF_W];
  end

  wire unused_timebase = ^timebase_i[`TK_TIMEBASE_W-1:`TK_TICK_W+IDX_W];

endmodule
