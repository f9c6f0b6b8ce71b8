// FIFO checker

module tk_fifo_chk #(
    parameter DEPTH = 4
) (
    input clk,
    input rst_n,
    input push_i,
    input full_o,
    input pop_i,
    input empty_o,
    input [$clog2(DEPTH+1)-1:0] level_o
);

  // Start the checks that look one edge back after the first edge
  reg past_valid;

  initial past_valid = 1'b0;

  always @(posedge clk) begin
    past_valid <= 1'b1;
  end

  wire pop_done;
  wire push_done;
  int  level_after;

  assign pop_done = pop_i && !empty_o;
  assign push_done = push_i && (!full_o || pop_done);
  assign level_after = int'(level_o) + int'(push_done) - int'(pop_done);

  // Push only with room and pop only with data
  a_no_overflow :
  assert property (@(posedge clk) rst_n && push_i && full_o |-> pop_i)
  else $error("%m: push while full");

  a_no_underflow :
  assert property (@(posedge clk) rst_n && pop_i |-> !empty_o)
  else $error("%m: pop while empty");

  // Keep level and flags consistent
  a_level_range :
  assert property (@(posedge clk) rst_n |-> int'(level_o) <= DEPTH)
  else $error("%m: level_o past DEPTH");

  a_flags :
  assert property (@(posedge clk) rst_n |-> full_o == (int'(level_o) == DEPTH) && empty_o == (level_o == 0))
  else $error("%m: full_o or empty_o disagrees with level_o");

  a_level_step :
  assert property (@(posedge clk) past_valid && $past(
      rst_n
  ) |-> int'(level_o) == $past(
      level_after
  ))
  else $error("%m: level_o did not follow the pushes and pops");

  a_reset :
  assert property (@(posedge clk) past_valid && !$past(
      rst_n
  ) |-> level_o == 0 && empty_o && !full_o)
  else $error("%m: FIFO not empty after reset");

endmodule

bind tk_fifo tk_fifo_chk #(
    .DEPTH(DEPTH)
) u_tk_fifo_chk (
    .clk(clk),
    .rst_n(rst_n),
    .push_i(push_i),
    .full_o(full_o),
    .pop_i(pop_i),
    .empty_o(empty_o),
    .level_o(level_o)
);
