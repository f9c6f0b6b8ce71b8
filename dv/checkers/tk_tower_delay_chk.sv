// Tower delay checker

`include "tk_defs.vh"

module tk_tower_delay_chk #(
    parameter STATE_W = 19,
    parameter DEPTH   = `TK_DELAY_MAX
) (
    input                   clk,
    input                   rst_n,
    input                   clear_i,
    input [`TK_DELAY_W-1:0] delay_i,
    input [`TK_DELAY_W-1:0] age_next_i,
    input [    STATE_W-1:0] state_i,
    input [    STATE_W-1:0] state_o
);

  localparam HIST = 64;

  // Check only after two reset cycles in a row. The reset synchronizers start
  // from random flops, so a single low sample at power-up is no reset.
  logic reset_seen = 1'b0;
  logic reset_last = 1'b0;
  always @(posedge clk) begin
    reset_last <= !rst_n;
    if (!rst_n && reset_last) reset_seen <= 1'b1;
  end

  // Keep the inputs of the last cycles, the cycles since the last clear and the delay history
  logic [    STATE_W-1:0] past         [HIST];
  logic [            6:0] since = 7'd0;
  logic [`TK_DELAY_W-1:0] delay_1;
  logic [`TK_DELAY_W-1:0] delay_2;

  always @(posedge clk) begin
    past[0] <= state_i;
    for (int k = 1; k < HIST; k++) past[k] <= past[k-1];
    if (!rst_n || clear_i) since <= 7'd1;
    else if (since < 7'd100) since <= since + 7'd1;
    delay_1 <= delay_i;
    delay_2 <= delay_1;
  end

  // Take the expected output from the history, with a state at or before the clear read as zero
  wire steady = (delay_i == delay_1) && (delay_1 == delay_2);
  wire [    STATE_W-1:0] expected = (delay_i == '0) ? state_i :
      (since > 7'(delay_i)) ? past[delay_i-1] : '0;

  // Release every state exactly the delay of the present cycle after it arrived
  a_aligned :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      delay_i <= DEPTH |-> state_o == expected);

  // Count the cycles since the clear exactly as the design does. The count
  // restarts in reset too, so the property holds on the sampled values of the
  // edge that ends the reset, where the disable sees the reset already gone in
  // some simulators.
  a_age_next :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen)
      since < 7'(2 ** `TK_DELAY_W - 1) |->
      7'(age_next_i) == ((!rst_n || clear_i) ? 7'd1 : since + 7'd1));

  a_delay_range :
  assert property (@(posedge clk) disable iff (!rst_n || !reset_seen) delay_i <= DEPTH);

  // See the deepest tap carry a state
  c_deepest :
  cover property (@(posedge clk) steady && delay_i == DEPTH && since > 7'(DEPTH) && state_o != '0);

endmodule

bind tk_tower_delay tk_tower_delay_chk #(
    .STATE_W(STATE_W),
    .DEPTH  (DEPTH)
) u_tower_delay_chk (
    .clk       (clk),
    .rst_n     (rst_n),
    .clear_i   (clear_i),
    .delay_i   (delay_i),
    .age_next_i(age_next_i),
    .state_i   (state_i),
    .state_o   (state_o)
);
