// Commit sequence cover points

module tk_commit_cover_chk (
    input clk,
    input rst_n,
    input host_req,
    input window_busy,
    input events_in_flight
);

  // An event is in flight from its window to its decision
  c_commit_in_flight :
  cover property (@(posedge clk) disable iff (!rst_n)
      host_req && (window_busy || events_in_flight));

endmodule

bind tk_cfg_commit tk_commit_cover_chk u_commit_cover_chk (
    .clk             (clk),
    .rst_n           (rst_n),
    .host_req        (host_req_i),
    .window_busy     (window_busy_i),
    .events_in_flight(events_in_flight_i)
);
