// Local reset checks of the testbench

localparam LR_MAX = 64;
localparam LR_IDLE = 0;
localparam LR_DURING = 1;
localparam LR_AFTER = 2;

// Expected resets from the model, in order of start
integer lr_exp_unit[0:LR_MAX-1];
integer lr_exp_start[0:LR_MAX-1];
integer lr_exp_late[0:LR_MAX-1];
reg lr_exp_seen[0:LR_MAX-1];
integer lr_exp_count;

// Reset in progress and its two accesses
integer lr_unit;
integer lr_start;
integer lr_state;
reg [15:0] lr_addr;
reg [31:0] lr_data;
reg lr_write;
reg lr_has_reg;
reg [N_UNITS-1:0] lr_prev;
reg [N_UNITS-1:0] lr_forced;
integer lr_done;

// Heartbeat levels waiting for the write slot, -1 for none
integer hb_pending[0:N_UNITS-1];
reg hb_due;

task local_setup;
  integer i;
  begin
    lr_exp_count = 0;
    lr_unit = -1;
    lr_state = LR_IDLE;
    lr_prev = {N_UNITS{1'b0}};
    lr_forced = {N_UNITS{1'b0}};
    lr_done = 0;
    for (i = 0; i < N_UNITS; i = i + 1) hb_pending[i] = -1;
    hb_due = 1'b0;
  end
endtask

// Take one expected reset from the expected file
task local_expect(input integer unit, input integer start, input integer late);
  begin
    if (lr_exp_count >= LR_MAX) tb_fail("too many expected local resets");
    lr_exp_unit[lr_exp_count] = unit;
    lr_exp_start[lr_exp_count] = start;
    lr_exp_late[lr_exp_count] = late;
    lr_exp_seen[lr_exp_count] = 1'b0;
    lr_exp_count = lr_exp_count + 1;
  end
endtask

// Pick the register that each unit answers with PSLVERR while in reset
task local_access_for(input integer unit);
  begin
    lr_has_reg = 1'b0;
    lr_write = 1'b0;
    lr_data = 32'h0;
    lr_addr = `TK_REG_ID;
    case (unit)
      `TK_UNIT_LINK: begin
        lr_addr = `TK_REG_LINK_BASE;
        lr_has_reg = 1'b1;
      end
      `TK_UNIT_HEALTH: begin
        lr_addr = `TK_REG_HM_STATUS_BASE;
        lr_has_reg = 1'b1;
      end
      `TK_UNIT_L1, `TK_UNIT_L2: begin
        lr_addr = `TK_REG_NN_WCMD;
        lr_data = 32'h2;
        lr_write = 1'b1;
        lr_has_reg = 1'b1;
      end
      10: begin
        lr_addr = `TK_REG_EVENT_NUMBER;
        lr_has_reg = 1'b1;
      end
      default: ;
    endcase
  end
endtask

// Ask for the heartbeat of one unit high or low, or released (level 2)
task heartbeat_force(input integer unit, input integer level);
  begin
    if (unit < 0 || unit >= N_UNITS) begin
      tb_fail($sformatf("no heartbeat of unit %0d in this design", unit));
    end else begin
      hb_pending[unit] = level;
      hb_due = 1'b1;
      lr_forced[unit] = level != 2;
    end
  end
endtask

// Apply the heartbeat levels asked for in this cycle
task heartbeat_deposit;
  integer u;
  begin
    for (u = 0; u < N_UNITS; u = u + 1) begin
      if (hb_pending[u] >= 0) begin
        heartbeat_apply(u, hb_pending[u]);
        hb_pending[u] = -1;
      end
    end
    hb_due = 1'b0;
  end
endtask

// Drive or release the heartbeat of one unit
task heartbeat_apply(input integer unit, input integer level);
  begin
    if (level == 2) begin
      case (unit)
        0: release dut.heartbeat[0];
        1: release dut.link_heartbeat;
        2: release dut.heartbeat[2];
        3: release dut.heartbeat[3];
        4: release dut.heartbeat[4];
        5: release dut.heartbeat[5];
        6: release dut.heartbeat[6];
        7: release dut.heartbeat[7];
        8: release dut.heartbeat[8];
        9: release dut.heartbeat[9];
`ifdef TK_UNIT_COUNT
        10: release dut.heartbeat[10];
`endif
        default: tb_fail($sformatf("no heartbeat of unit %0d in this design", unit));
      endcase
    end else if (level == 1) begin
      case (unit)
        0: force dut.heartbeat[0] = 1'b1;
        1: force dut.link_heartbeat = {N_TOWERS{1'b1}};
        2: force dut.heartbeat[2] = 1'b1;
        3: force dut.heartbeat[3] = 1'b1;
        4: force dut.heartbeat[4] = 1'b1;
        5: force dut.heartbeat[5] = 1'b1;
        6: force dut.heartbeat[6] = 1'b1;
        7: force dut.heartbeat[7] = 1'b1;
        8: force dut.heartbeat[8] = 1'b1;
        9: force dut.heartbeat[9] = 1'b1;
`ifdef TK_UNIT_COUNT
        10: force dut.heartbeat[10] = 1'b1;
`endif
        default: tb_fail($sformatf("no heartbeat of unit %0d in this design", unit));
      endcase
    end else begin
      case (unit)
        0: force dut.heartbeat[0] = 1'b0;
        1: force dut.link_heartbeat = {N_TOWERS{1'b0}};
        2: force dut.heartbeat[2] = 1'b0;
        3: force dut.heartbeat[3] = 1'b0;
        4: force dut.heartbeat[4] = 1'b0;
        5: force dut.heartbeat[5] = 1'b0;
        6: force dut.heartbeat[6] = 1'b0;
        7: force dut.heartbeat[7] = 1'b0;
        8: force dut.heartbeat[8] = 1'b0;
        9: force dut.heartbeat[9] = 1'b0;
`ifdef TK_UNIT_COUNT
        10: force dut.heartbeat[10] = 1'b0;
`endif
        default: tb_fail($sformatf("no heartbeat of unit %0d in this design", unit));
      endcase
    end
  end
endtask

task local_issue(input integer start);
  begin
    apb_pri_valid = 1'b1;
    apb_pri_done = 1'b0;
    apb_pri_addr = lr_addr;
    apb_pri_data = lr_data;
    apb_pri_write = lr_write;
    apb_pri_start = start;
  end
endtask

// Match a reset that has just started against the model
task local_started(input integer unit, input integer now);
  integer i;
  integer found;
  begin
    found = -1;
    for (i = 0; i < lr_exp_count; i = i + 1) begin
      if (found < 0 && !lr_exp_seen[i] && lr_exp_unit[i] == unit) found = i;
    end
    if (found < 0) begin
      tb_fail($sformatf("unexpected local reset of unit %0d in cycle %0d", unit, now));
    end else if (now < lr_exp_start[found] || now > lr_exp_start[found] + lr_exp_late[found]) begin
      if (lr_exp_late[found] == 0) begin
        tb_fail($sformatf("local reset of unit %0d started in cycle %0d, expected %0d", unit, now,
                          lr_exp_start[found]));
      end else begin
        tb_fail($sformatf("local reset of unit %0d started in cycle %0d, expected %0d to %0d", unit,
                          now, lr_exp_start[found], lr_exp_start[found] + lr_exp_late[found]));
      end
    end else begin
      lr_exp_seen[found] = 1'b1;
    end
    $display("[%0d] unit %0d in local reset", now, unit);
    if (lr_forced[unit]) heartbeat_force(unit, 2);
    if (lr_state != LR_IDLE) begin
      tb_fail($sformatf("local reset of unit %0d while the checks of unit %0d run", unit, lr_unit));
    end
    lr_unit = unit;
    lr_start = now;
    local_access_for(unit);
    apb_hold_until = now + 17;

    // Nothing answers during a reset of the configuration unit, so only the access after it runs
    if (unit == `TK_UNIT_CFG) begin
      local_issue(now + 16);
      lr_state = LR_AFTER;
    end else begin
      local_issue(now + 1);
      lr_state = LR_DURING;
    end
  end
endtask

// Prepare the weight address so that the row reads of the neural units are legal
task local_prepare(input integer unit, input integer now);
  integer ticket;
  begin
    if (unit == `TK_UNIT_L1 || unit == `TK_UNIT_L2) begin
      ticket = apb_push(1'b1, `TK_REG_NN_WADDR, unit == `TK_UNIT_L2 ? 32'h400 : 32'h0, 32'h0,
                        APB_W_OK, now);
    end
  end
endtask

// An ID read that no reset concerns is served with its one wait state
task local_check_wait(input string phase);
  begin
    if (!lr_write && lr_addr == `TK_REG_ID && apb_pri_end != apb_pri_setup + 2) begin
      tb_fail($sformatf("ID read %0s the local reset of unit %0d set up in cycle %0d: PREADY high in cycle %0d, expected %0d",
                        phase, lr_unit, apb_pri_setup, apb_pri_end, apb_pri_setup + 2));
    end
  end
endtask

// Follow every local reset and its accesses at the end of each cycle
task local_monitor(input integer now);
  integer u;
  reg [N_UNITS-1:0] level;
  begin
    level = dut.unit_rst;
    if (^level === 1'bx) tb_fail($sformatf("unit reset unknown in cycle %0d", now));
    for (u = 0; u < N_UNITS; u = u + 1) begin
      if (level[u] && !lr_prev[u]) local_started(u, now);
    end

    if (lr_state != LR_IDLE) begin
      if (now < lr_start + 16 && level[lr_unit] !== 1'b1) begin
        tb_fail($sformatf("local reset of unit %0d shorter than 16 cycles", lr_unit));
      end
      if (now == lr_start + 16 && level[lr_unit] !== 1'b0) begin
        tb_fail($sformatf("local reset of unit %0d longer than 16 cycles", lr_unit));
      end
      if (lr_unit == `TK_UNIT_CFG && now < lr_start + 16 && s_apb_pready === 1'b1) begin
        tb_fail("PREADY high during the local reset of the configuration unit");
      end
    end

    if (lr_state == LR_DURING) begin
      if (apb_pri_done) begin
        if (apb_pri_err !== lr_has_reg) begin
          tb_fail($sformatf("access to %h during the local reset of unit %0d: PSLVERR %0d, expected %0d",
                            lr_addr, lr_unit, apb_pri_err, lr_has_reg));
        end
        local_check_wait("during");
        $display("[%0d] access to %h during the reset ended with PSLVERR %0d", now, lr_addr,
                 apb_pri_err);
        local_issue(lr_start + 16);
        lr_state = LR_AFTER;
      end else if (now >= lr_start + 15) begin
        tb_fail($sformatf("access to %h during the local reset of unit %0d did not end in the reset",
                          lr_addr, lr_unit));
      end
    end else if (lr_state == LR_AFTER && apb_pri_done) begin
      if (apb_pri_setup != lr_start + 16) begin
        tb_fail($sformatf("access after the reset started in cycle %0d, not %0d", apb_pri_setup,
                          lr_start + 16));
      end
      if (apb_pri_err !== 1'b0) begin
        tb_fail($sformatf("access to %h in the first cycle after the local reset of unit %0d: PSLVERR",
                          lr_addr, lr_unit));
      end
      if (!lr_write && lr_addr == `TK_REG_ID && apb_pri_rdata !== `TK_ID_VALUE) begin
        tb_fail($sformatf("ID read after the local reset returned %h", apb_pri_rdata));
      end
      local_check_wait("after");
      $display("[%0d] access to %h in the first cycle after the reset (cycle %0d) done", now,
               lr_addr, apb_pri_setup);
      lr_state = LR_IDLE;
      lr_done = lr_done + 1;
    end
    lr_prev = level;
  end
endtask

// Every expected reset must have happened, with both accesses done
task local_final;
  integer i;
  begin
    for (i = 0; i < lr_exp_count; i = i + 1) begin
      if (!lr_exp_seen[i]) begin
        tb_fail($sformatf("no local reset of unit %0d from cycle %0d", lr_exp_unit[i],
                          lr_exp_start[i]));
      end
    end
    if (lr_state != LR_IDLE) begin
      tb_fail($sformatf("checks of the local reset of unit %0d not completed", lr_unit));
    end
    if (lr_exp_count > 0) begin
      $display("[%0d] %0d local resets as expected, each with its accesses", cyc, lr_done);
    end
  end
endtask
