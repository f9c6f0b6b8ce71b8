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
