// Log FIFO checker

bind tk_log_fifo tk_fifo_chk #(
    .DEPTH(DEPTH)
) u_tk_fifo_chk (
    .clk    (clk),
    .rst_n  (rst_n),
    .push_i (push_i),
    .full_o (full_o),
    .pop_i  (pop_i),
    .empty_o(empty_o),
    .level_o(level_o)
);
