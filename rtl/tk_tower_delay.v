// Tower delay

`include "tk_defs.vh"

module tk_tower_delay #(
    parameter STATE_W = 19,
    parameter DEPTH   = `TK_DELAY_MAX
) (
    input                    clk,
    input                    rst_n,
    input                    clear_i,
    input  [`TK_DELAY_W-1:0] delay_i,
    input  [`TK_DELAY_W-1:0] age_next_i,
    input  [    STATE_W-1:0] state_i,
    output [    STATE_W-1:0] state_o
);

  // The output register is the last stage, so the deepest tap is two short of the delay
  localparam STAGES = DEPTH - 1;
  localparam [`TK_DELAY_W-1:0] TAP_OFFSET = 2;

  // Decode the delay a cycle ahead. These registers reload every cycle, through
  // reset as well, so an upset lasts one cycle and no write depends on the delay.
  reg                   zero_reg;
  reg                   one_reg;
  reg                   valid_reg;
  reg [`TK_DELAY_W-1:0] tap_reg;

  always @(posedge clk) begin
    zero_reg  <= (delay_i == {`TK_DELAY_W{1'b0}});
    one_reg   <= (delay_i == {{(`TK_DELAY_W - 1) {1'b0}}, 1'b1});
    valid_reg <= (age_next_i >= delay_i);
    tap_reg   <= delay_i - TAP_OFFSET;
  end

  // Shift every state through the stages
  reg     [STATE_W-1:0] stage_reg[0:STAGES-1];
  integer               s;

  always @(posedge clk) begin
    stage_reg[0] <= state_i;
    for (s = 1; s < STAGES; s = s + 1) begin
      stage_reg[s] <= stage_reg[s-1];
    end
  end

  // Select the state that leaves in the next cycle
  reg     [STATE_W-1:0] tap;
  integer               k;

  always @* begin
    tap = {STATE_W{one_reg}} & state_i;
    for (k = 0; k < STAGES; k = k + 1) begin
      tap = tap | ({STATE_W{tap_reg == k[`TK_DELAY_W-1:0]}} & stage_reg[k]);
    end
  end

  // Read a state taken at or before the last clear as unknown with zero primitives
  reg [STATE_W-1:0] out_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_i || !valid_reg) begin
      out_reg <= {STATE_W{1'b0}};
    end else begin
      out_reg <= tap;
    end
  end

  assign state_o = zero_reg ? state_i : out_reg;

endmodule
