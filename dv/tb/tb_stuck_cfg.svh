// Stuck state of the configuration unit

`ifndef TB_STUCK_CFG_PATH
`define TB_STUCK_CFG_PATH dut.u_cfg
`endif

localparam [15:0] STUCK_UNITS_CFG = 16'h0100;

// Scrubber state code past the last legal one, with word index 0 and no stale mark
localparam [12:0] STUCK_CFG_SCRUB = {3'b111, 10'd0};

task stuck_cfg_load;
  begin
    `TB_STUCK_CFG_PATH.u_scrub.u_control.copy0_reg = STUCK_CFG_SCRUB;
    `TB_STUCK_CFG_PATH.u_scrub.u_control.copy1_reg = STUCK_CFG_SCRUB;
    `TB_STUCK_CFG_PATH.u_scrub.u_control.copy2_reg = STUCK_CFG_SCRUB;
  end
endtask

task stuck_force_cfg(input integer unit);
  begin
    if (unit == `TK_UNIT_CFG) begin
      // Load all three copies on two falling edges, so the vote holds the illegal
      // state across one rising edge
      @(negedge clk);
      stuck_cfg_load();
      @(negedge clk);
      stuck_cfg_load();
      $display("stuck: configuration scrubber parked in an illegal state");
    end else begin
      $display("stuck: unit %0d is not a configuration unit", unit);
    end
  end
endtask
