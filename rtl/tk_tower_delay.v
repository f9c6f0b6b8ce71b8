// Tower delay

`include "tk_defs.vh"

module tk_tower_delay #(
    parameter STATE_W = 19,
    parameter DEPTH   = `TK_DELAY_MAX
) (
    input                    clk,
    input                    rst_n,
    /* verilator lint_off UNUSEDSIGNAL */  // a clear reaches the line through age_next_i
    input                    clear_i,
    /* verilator lint_on UNUSEDSIGNAL */
    input  [`TK_DELAY_W-1:0] delay_i,
    input  [`TK_DELAY_W-1:0] age_next_i,
    input  [    STATE_W-1:0] state_i,
    output [    STATE_W-1:0] state_o
);

  // Shift every state through the stages, stage k holding the state of k + 1 cycles ago
  reg     [STATE_W-1:0] stage_reg[0:DEPTH-1];
  integer               s;

  always @(posedge clk) begin
    stage_reg[0] <= state_i;
    for (s = 1; s < DEPTH; s = s + 1) begin
      stage_reg[s] <= stage_reg[s-1];
    end
  end

  // Keep the cycles since the last clear as seen in this cycle. The register
  // reloads from the triplicated count every cycle, so an upset lasts one cycle.
  reg [`TK_DELAY_W-1:0] age_reg;

  always @(posedge clk) begin
    if (!rst_n) begin
      age_reg <= {{(`TK_DELAY_W - 1) {1'b0}}, 1'b1};
    end else begin
      age_reg <= age_next_i;
    end
  end

  // Select the tap with the delay of this cycle, so that a delay change takes
  // effect in the cycle in which the word reads new. The decode is a 6-bit
  // equality per tap in front of a flat AND-OR.
  wire                  zero = (delay_i == {`TK_DELAY_W{1'b0}});
  reg     [STATE_W-1:0] tap;
  integer               k;

  always @* begin
    tap = {STATE_W{zero}} & state_i;
    for (k = 1; k <= DEPTH; k = k + 1) begin
      tap = tap | ({STATE_W{delay_i == k[`TK_DELAY_W-1:0]}} & stage_reg[k-1]);
    end
  end

  // Read a state taken at or before the last clear as unknown with zero primitives
  wire valid = zero || (age_reg > delay_i);

  assign state_o = {STATE_W{valid}} & tap;

endmodule
