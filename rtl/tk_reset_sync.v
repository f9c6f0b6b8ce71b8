// Reset synchronizer

module tk_reset_sync #(
    parameter STAGES = 2
) (
    input  clk,
    input  rst_n_i,
    output rst_n_o
);

  // Shift the raw reset through plain flops, so both edges take STAGES clocks
  (* async_reg = "true" *)
  reg [STAGES-1:0] stage_reg;

  generate
    if (STAGES < 2) begin : g_bad_stages
      $error("tk_reset_sync needs at least two stages");
    end else begin : g_stages
      always @(posedge clk) begin
        stage_reg <= {stage_reg[STAGES-2:0], rst_n_i};
      end
    end
  endgenerate

  assign rst_n_o = stage_reg[STAGES-1];

endmodule
