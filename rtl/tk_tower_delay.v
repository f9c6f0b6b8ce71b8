// Tower delay

`include "tk_defs.vh"

module tk_tower_delay #(
    parameter STATE_W = 19,
    parameter DEPTH   = 8
) (
    input                    clk,
    input                    rst_n,
    input                    clear_i,
    input  [`TK_DELAY_W-1:0] delay_i,
    input  [`TK_DELAY_W-1:0] stamp_i,
    input  [    STATE_W-1:0] state_i,
    output [    STATE_W-1:0] state_o
);

  localparam ENTRY_W = STATE_W + `TK_DELAY_W;
  localparam LEVEL_W = $clog2(DEPTH + 1);

  wire               delay_zero = (delay_i == {`TK_DELAY_W{1'b0}});
  wire               delay_one = (delay_i == {{(`TK_DELAY_W - 1) {1'b0}}, 1'b1});
  wire               use_queue = ~delay_zero & ~delay_one;

  // Remember the previous state, which is also the one-cycle delay
  reg  [STATE_W-1:0] last_reg;
  wire               change = (state_i != last_reg);

  always @(posedge clk) begin
    if (!rst_n || clear_i) begin
      last_reg <= {STATE_W{1'b0}};
    end else begin
      last_reg <= state_i;
    end
  end

  // Queue each change with its arrival stamp
  wire                   queue_rst_n = rst_n & ~clear_i;
  wire                   push = change & use_queue & ~clear_i;
  /* verilator lint_off UNUSEDSIGNAL */  // full and level are watched by the bound checker
  wire                   full;
  wire [    LEVEL_W-1:0] level;
  /* verilator lint_on UNUSEDSIGNAL */
  wire                   empty;
  wire [    ENTRY_W-1:0] head;
  wire [    STATE_W-1:0] head_state = head[STATE_W-1:0];
  wire [`TK_DELAY_W-1:0] head_stamp = head[ENTRY_W-1:STATE_W];

  // Release the head in the cycle before its age reaches the delay
  wire [`TK_DELAY_W-1:0] head_age = stamp_i - head_stamp;
  wire [`TK_DELAY_W-1:0] release_age = delay_i - 1'b1;
  wire                   pop = ~empty & (head_age >= release_age);

  tk_fifo #(
      .WIDTH   (ENTRY_W),
      .DEPTH   (DEPTH),
      .TMR_PTRS(0)
  ) u_queue (
      .clk        (clk),
      .rst_n      (queue_rst_n),
      .push_i     (push),
      .push_data_i({stamp_i, state_i}),
      .full_o     (full),
      .pop_i      (pop),
      .pop_data_o (head),
      .empty_o    (empty),
      .level_o    (level)
  );

  // Hold the released state
  reg [STATE_W-1:0] out_reg;

  always @(posedge clk) begin
    if (!rst_n || clear_i) begin
      out_reg <= {STATE_W{1'b0}};
    end else if (pop) begin
      out_reg <= head_state;
    end
  end

  assign state_o = delay_zero ? state_i : delay_one ? last_reg : out_reg;

endmodule
