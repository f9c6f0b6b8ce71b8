// Local reset checks of the testbench

localparam LR_IDLE = 0;
localparam LR_FORCED = 1;
localparam LR_DURING = 2;
localparam LR_AFTER = 3;
localparam LR_DONE = 4;

task local_setup;
  begin
    lr_unit = -1;
    lr_link = 0;
    lr_at = -1;
    lr_state = LR_IDLE;
    if ($value$plusargs("local_unit=%d", lr_unit)) begin
      if (!$value$plusargs("local_at=%d", lr_at)) lr_at = -1;
      if (!$value$plusargs("local_link=%d", lr_link)) lr_link = 0;
      force_invariant = 1'b1;
      allow_cut = (lr_unit == `TK_UNIT_EVT_OUT);
      lr_has_reg = 1'b0;
      lr_write = 1'b0;
      lr_data = 32'h0;
      lr_addr = `TK_REG_ID;
      case (lr_unit)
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
        default: ;
      endcase
      $display("local reset of unit %0d from forced heartbeat loss at cycle %0d", lr_unit, lr_at);
    end
  end
endtask

task heartbeat_force(input integer unit, input integer link, input hold);
  begin
    if (hold) begin
      case (unit)
        0: force dut.heartbeat[0] = 1'b0;
        2: force dut.heartbeat[2] = 1'b0;
        3: force dut.heartbeat[3] = 1'b0;
        4: force dut.heartbeat[4] = 1'b0;
        5: force dut.heartbeat[5] = 1'b0;
        6: force dut.heartbeat[6] = 1'b0;
        7: force dut.heartbeat[7] = 1'b0;
        8: force dut.heartbeat[8] = 1'b0;
        9: force dut.heartbeat[9] = 1'b0;
        default:
        case (link)
          0: force dut.link_heartbeat[0] = 1'b0;
          5: force dut.link_heartbeat[5] = 1'b0;
          default: force dut.link_heartbeat[N_TOWERS-1] = 1'b0;
        endcase
      endcase
    end else begin
      case (unit)
        0: release dut.heartbeat[0];
        2: release dut.heartbeat[2];
        3: release dut.heartbeat[3];
        4: release dut.heartbeat[4];
        5: release dut.heartbeat[5];
        6: release dut.heartbeat[6];
        7: release dut.heartbeat[7];
        8: release dut.heartbeat[8];
        9: release dut.heartbeat[9];
        default:
        case (link)
          0: release dut.link_heartbeat[0];
          5: release dut.link_heartbeat[5];
          default: release dut.link_heartbeat[N_TOWERS-1];
        endcase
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

// Force the heartbeat low at the chosen cycle
task local_drive(input integer now);
  integer ticket;
  begin
    if (lr_unit >= 0 && lr_state == LR_IDLE && timed_go && now >= lr_at && lr_at >= 0) begin
      heartbeat_force(lr_unit, lr_link, 1'b1);
      lr_state = LR_FORCED;
      $display("[%0d] heartbeat of unit %0d forced low", now, lr_unit);
      if (lr_unit == `TK_UNIT_L1 || lr_unit == `TK_UNIT_L2) begin
        ticket = apb_push(1'b1, `TK_REG_NN_WADDR, lr_unit == `TK_UNIT_L2 ? 32'h400 : 32'h0, 32'h0,
                          APB_W_OK, now);
      end
    end
  end
endtask

// Follow the local reset and its accesses at the end of each cycle
task local_monitor(input integer now);
  reg in_reset;
  begin
    if (lr_unit >= 0 && lr_state != LR_IDLE && lr_state != LR_DONE) begin
      in_reset = dut.unit_rst[lr_unit];
      if (lr_state == LR_FORCED && in_reset === 1'b1) begin
        lr_start = now;
        heartbeat_force(lr_unit, lr_link, 1'b0);
        apb_hold_until = now + 17;
        $display("[%0d] unit %0d in local reset, heartbeat released", now, lr_unit);
        if (lr_unit == `TK_UNIT_CFG) begin
          local_issue(now + 16);
          lr_state = LR_AFTER;
        end else begin
          local_issue(now + 1);
          lr_state = LR_DURING;
        end
      end else if (lr_state == LR_DURING) begin
        if (apb_pri_done) begin
          if (apb_pri_err !== lr_has_reg) begin
            tb_fail($sformatf("access to %h during the local reset of unit %0d: PSLVERR %0d, expected %0d",
                              lr_addr, lr_unit, apb_pri_err, lr_has_reg));
          end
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
        $display("[%0d] access to %h in the first cycle after the reset (cycle %0d) done", now,
                 lr_addr, apb_pri_setup);
        lr_state = LR_DONE;
      end
      if (lr_state != LR_FORCED) begin
        if (now >= lr_start && now < lr_start + 16 && in_reset !== 1'b1) begin
          tb_fail($sformatf("local reset of unit %0d shorter than 16 cycles", lr_unit));
        end
        if (now == lr_start + 16 && in_reset !== 1'b0) begin
          tb_fail($sformatf("local reset of unit %0d longer than 16 cycles", lr_unit));
        end
        if (lr_unit == `TK_UNIT_CFG && now >= lr_start && now < lr_start + 16 &&
            s_apb_pready === 1'b1) begin
          tb_fail("PREADY high during the local reset of the configuration unit");
        end
      end
    end
  end
endtask

// Fault log entry and reset count after the case
task local_final;
  reg [31:0] status;
  reg [31:0] head;
  reg [31:0] resets;
  begin
    if (lr_unit >= 0) begin
      if (lr_state != LR_DONE) begin
        tb_fail($sformatf("local reset of unit %0d not completed (state %0d)", lr_unit, lr_state));
      end
      apb_read_ok(`TK_REG_FAULT_STATUS, status);
      apb_read_ok(`TK_REG_FAULT_HEAD, head);
      apb_read_ok(`TK_REG_WD_RESETS, resets);
      $display("fault log: FAULT_STATUS %h, FAULT_HEAD %h, WD_RESETS %h", status, head, resets);
      if (status[5:0] < 1 || !head[31] || head[3:0] != lr_unit[3:0] ||
          head[11:8] != `TK_CAUSE_WATCHDOG) begin
        tb_fail($sformatf("fault log head %h, expected unit %0d cause WATCHDOG", head, lr_unit));
      end
      if (resets[15:0] != 16'd1) begin
        tb_fail($sformatf("WD_RESETS %0d, expected 1", resets[15:0]));
      end
    end
  end
endtask
