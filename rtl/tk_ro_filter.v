// Readout glitch filter and holdoff

`include "tk_defs.vh"

module tk_ro_filter (
    input                      clk,
    input                      rst_n,
    input                      local_rst_i,
    input                      level_i,
    input  [ `TK_GLITCH_W-1:0] width_i,
    input  [`TK_HOLDOFF_W-1:0] holdoff_i,
    output                     pulse_o
);

  localparam RUN_W = `TK_GLITCH_W;
  localparam HOLD_W = `TK_HOLDOFF_W;
  localparam [RUN_W-1:0] RUN_MAX = {RUN_W{1'b1}};

  reg [RUN_W-1:0] run_reg;
  reg [HOLD_W-1:0] hold_reg;
  reg pulse_reg;

  // Fire when this cycle completes the minimum width outside the holdoff
  wire [RUN_W:0] run_count = {1'b0, run_reg} + 1'b1;
  wire fire = level_i & (run_count == {1'b0, width_i}) & (hold_reg == {HOLD_W{1'b0}});

  // Count the high run, saturating, and the holdoff down to zero
  always @(posedge clk) begin
    if (~rst_n | local_rst_i) begin
      run_reg   <= {RUN_W{1'b0}};
      hold_reg  <= {HOLD_W{1'b0}};
      pulse_reg <= 1'b0;
    end else begin
      if (~level_i) begin
        run_reg <= {RUN_W{1'b0}};
      end else if (run_reg != RUN_MAX) begin
        run_reg <= run_reg + 1'b1;
      end

      if (fire) begin
        hold_reg <= holdoff_i;
      end else if (hold_reg != {HOLD_W{1'b0}}) begin
        hold_reg <= hold_reg - 1'b1;
      end

      pulse_reg <= fire;
    end
  end

  assign pulse_o = pulse_reg;

endmodule
