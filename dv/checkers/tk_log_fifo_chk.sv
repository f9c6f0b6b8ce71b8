// Log FIFO checker

// A log may offer a push when full, which it drops unless a pop comes with it,
// so the FIFO rules apply to the accepted push

bind tk_log_fifo tk_fifo_chk #(
    .DEPTH(DEPTH)
) u_tk_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .push_i (do_push),
    .full_o (full_o),
    .pop_i  (pop_i),
    .empty_o(empty_o),
    .level_o(level_o)
);

bind tk_log_fifo tk_log_fifo_chk #(
    .DEPTH(DEPTH)
) u_tk_log_fifo_chk (
    .clk         (clk),
    .rst_n       (rst_n),
    .do_push     (do_push),
    .walk_ptr    (walk_ptr),
    .check_held  (check_held),
    .check_single(check_single),
    .check_pushed(check_pushed),
    .scrub_write (scrub_write)
);

module tk_log_fifo_chk #(
    parameter DEPTH = 32
) (
    input clk,
    input rst_n,
    input do_push,
    input [$clog2(DEPTH)-1:0] walk_ptr,
    input check_held,
    input check_single,
    input check_pushed,
    input scrub_write
);

  // Step the walk by one slot every cycle
  a_walk_steps :
  assert property (@(posedge clk) rst_n && $past(rst_n) |-> walk_ptr == $past(walk_ptr) + 1'b1)
  else $error("%m: walk pointer did not step by one");

  // Write back only a held, corrected slot, and never beside a push
  a_scrub_held :
  assert property (@(posedge clk) rst_n && scrub_write |-> check_held && check_single)
  else $error("%m: write-back of a free or clean slot");

  a_scrub_no_push :
  assert property (@(posedge clk) rst_n && scrub_write |-> !do_push && !check_pushed)
  else $error("%m: write-back beside a push");

  c_scrub :
  cover property (@(posedge clk) rst_n && scrub_write);

endmodule
