// APB master of the testbench

localparam APB_Q = 1024;
localparam APB_W_OK = 0;
localparam APB_W_ERR = 1;
localparam APB_R_CHECK = 2;
localparam APB_R_ERR = 3;
localparam APB_RAW = 4;
localparam APB_R_SWITCH = 5;

localparam APB_IDLE = 0;
localparam APB_SETUP = 1;
localparam APB_ACCESS = 2;

reg [15:0] apb_q_addr[0:APB_Q-1];
reg [31:0] apb_q_data[0:APB_Q-1];
reg [31:0] apb_q_mask[0:APB_Q-1];
reg [2:0] apb_q_mode[0:APB_Q-1];
reg apb_q_write[0:APB_Q-1];
integer apb_q_start[0:APB_Q-1];
integer apb_q_ready[0:APB_Q-1];
integer apb_q_switch[0:APB_Q-1];
reg [31:0] apb_q_new[0:APB_Q-1];
integer apb_next_ready;
reg [31:0] apb_r_data[0:APB_Q-1];
reg apb_r_err[0:APB_Q-1];
integer apb_r_setup[0:APB_Q-1];
integer apb_r_done[0:APB_Q-1];
integer apb_tail;
integer apb_head;
integer apb_state;
integer apb_hold_until;

// Priority slot used by the local reset checks
reg apb_pri_valid;
reg [15:0] apb_pri_addr;
reg [31:0] apb_pri_data;
reg apb_pri_write;
integer apb_pri_start;
reg apb_pri_active;
reg apb_pri_done;
reg apb_pri_err;
reg [31:0] apb_pri_rdata;
integer apb_pri_setup;
integer apb_pri_end;

reg [15:0] apb_cur_addr;
reg [31:0] apb_cur_data;
reg apb_cur_write;
integer apb_cur_setup;

// Queue an access and return its ticket
function integer apb_push(input write, input [15:0] addr, input [31:0] data, input [31:0] mask,
                          input [2:0] mode, input integer start);
  integer slot;
  begin
    slot = apb_tail % APB_Q;
    apb_q_write[slot] = write;
    apb_q_addr[slot] = addr;
    apb_q_data[slot] = data;
    apb_q_mask[slot] = mask;
    apb_q_mode[slot] = mode;
    apb_q_start[slot] = start;
    apb_q_ready[slot] = apb_next_ready;
    apb_next_ready = -1;
    apb_push = apb_tail;
    apb_tail = apb_tail + 1;
  end
endfunction

// Drop the queue at a global reset and leave a started transfer on the pins
task apb_drop_queue;
  begin
    apb_next_ready = -1;
    apb_head = apb_tail;
    apb_pri_valid = 1'b0;
    apb_pri_active = 1'b0;
  end
endtask

// Hold a transfer on the pins until the reset takes it. A setup phase still moves on
// to its access phase, and a transfer that the slave completes is ended.
task apb_hold_pins;
  begin
    if (s_apb_psel && s_apb_penable && s_apb_pready === 1'b1) begin
      s_apb_psel <= 1'b0;
      s_apb_penable <= 1'b0;
    end else if (s_apb_psel && !s_apb_penable) begin
      s_apb_penable <= 1'b1;
    end
  end
endtask

// Drop the bus at once, as a master reset by the same rst_n does
task apb_drop_pins;
  begin
    s_apb_psel <= 1'b0;
    s_apb_penable <= 1'b0;
    apb_state = APB_IDLE;
  end
endtask

// Check a read whose expected value depends on its access cycle. The old value
// holds for an access cycle before the switch cycle, the new one from it on.
task apb_check_switch(input integer slot);
  integer access;
  reg [31:0] expected;
  begin
    access = apb_r_done[slot] - 1;
    expected = access < apb_q_switch[slot] ? apb_q_data[slot] : apb_q_new[slot];
    if (apb_r_err[slot]) begin
      tb_fail($sformatf("read %h set up in cycle %0d completed with PSLVERR at cycle %0d",
                        apb_q_addr[slot], apb_r_setup[slot], apb_r_done[slot]));
    end else if ((apb_r_data[slot] & apb_q_mask[slot]) !== (expected & apb_q_mask[slot])) begin
      tb_fail($sformatf("read %h set up in cycle %0d, access %0d, switch %0d: %h, expected %h under mask %h",
                        apb_q_addr[slot], apb_r_setup[slot], access, apb_q_switch[slot],
                        apb_r_data[slot], expected, apb_q_mask[slot]));
    end else begin
      $display("[%0d] read %h set up in cycle %0d, access %0d, switch %0d: %h as expected",
               apb_r_done[slot], apb_q_addr[slot], apb_r_setup[slot], access, apb_q_switch[slot],
               apb_r_data[slot] & apb_q_mask[slot]);
    end
  end
endtask

// Check a completed queued access
task apb_check(input integer ticket);
  integer slot;
  begin
    slot = ticket % APB_Q;
    if (apb_q_ready[slot] >= 0 && apb_r_done[slot] != apb_q_ready[slot]) begin
      tb_fail($sformatf("access %h set up in cycle %0d: PREADY high in cycle %0d, expected %0d",
                        apb_q_addr[slot], apb_r_setup[slot], apb_r_done[slot], apb_q_ready[slot]));
    end
    case (apb_q_mode[slot])
      APB_W_OK:
      if (apb_r_err[slot]) begin
        tb_fail($sformatf("write %h = %h completed with PSLVERR at cycle %0d", apb_q_addr[slot],
                          apb_q_data[slot], apb_r_done[slot]));
      end
      APB_W_ERR:
      if (!apb_r_err[slot]) begin
        tb_fail($sformatf("write %h = %h completed without PSLVERR", apb_q_addr[slot],
                          apb_q_data[slot]));
      end
      APB_R_CHECK:
      if (apb_r_err[slot]) begin
        tb_fail($sformatf("read %h completed with PSLVERR at cycle %0d", apb_q_addr[slot],
                          apb_r_done[slot]));
      end else if ((apb_r_data[slot] & apb_q_mask[slot]) !== (apb_q_data[slot] & apb_q_mask[slot])) begin
        tb_fail($sformatf("read %h at cycle %0d: %h, expected %h under mask %h", apb_q_addr[slot],
                          apb_r_setup[slot], apb_r_data[slot], apb_q_data[slot], apb_q_mask[slot]));
      end
      APB_R_SWITCH: apb_check_switch(slot);
      APB_R_ERR:
      if (!apb_r_err[slot]) begin
        tb_fail($sformatf("read %h completed without PSLVERR", apb_q_addr[slot]));
      end
      default: ;
    endcase
  end
endtask

// Step the bus once per cycle: complete, then start the next access
task apb_step(input integer now);
  integer slot;
  begin
    if (apb_state == APB_ACCESS && s_apb_pready === 1'b1) begin
      if (apb_pri_active) begin
        apb_pri_active = 1'b0;
        apb_pri_done = 1'b1;
        apb_pri_err = s_apb_pslverr;
        apb_pri_rdata = s_apb_prdata;
        apb_pri_end = now - 1;
      end else begin
        slot = apb_head % APB_Q;
        apb_r_data[slot] = s_apb_prdata;
        apb_r_err[slot] = (s_apb_pslverr === 1'b1);
        apb_r_setup[slot] = apb_cur_setup;
        apb_r_done[slot] = now - 1;
        apb_check(apb_head);
        apb_head = apb_head + 1;
      end
      apb_state = APB_IDLE;
    end

    if (apb_state == APB_SETUP) begin
      s_apb_penable <= 1'b1;
      apb_state = APB_ACCESS;
    end else if (apb_state == APB_IDLE) begin
      if (apb_pri_valid && apb_pri_start <= now) begin
        apb_pri_valid = 1'b0;
        apb_pri_active = 1'b1;
        apb_pri_setup = now;
        apb_cur_addr = apb_pri_addr;
        apb_cur_data = apb_pri_data;
        apb_cur_write = apb_pri_write;
        apb_cur_setup = now;
        apb_state = APB_SETUP;
      end else if (apb_head != apb_tail && apb_q_start[apb_head%APB_Q] <= now &&
                   now >= apb_hold_until && !apb_pri_valid) begin
        slot = apb_head % APB_Q;
        apb_cur_addr = apb_q_addr[slot];
        apb_cur_data = apb_q_data[slot];
        apb_cur_write = apb_q_write[slot];
        apb_cur_setup = now;
        apb_state = APB_SETUP;
      end
      if (apb_state == APB_SETUP) begin
        s_apb_psel <= 1'b1;
        s_apb_penable <= 1'b0;
        s_apb_pwrite <= apb_cur_write;
        s_apb_paddr <= apb_cur_addr;
        s_apb_pwdata <= apb_cur_write ? apb_cur_data : 32'h0;
        s_apb_pstrb <= apb_cur_write ? 4'hF : 4'h0;
      end else begin
        s_apb_psel <= 1'b0;
        s_apb_penable <= 1'b0;
      end
    end
  end
endtask

// Blocking accesses for the setup and final phases
task apb_wait(input integer ticket);
  begin
    while (apb_head <= ticket && !pass_abort) @(posedge clk);
  end
endtask

task apb_write(input [15:0] addr, input [31:0] data, input [2:0] mode);
  integer ticket;
  begin
    ticket = apb_push(1'b1, addr, data, 32'h0, mode, 0);
    apb_wait(ticket);
  end
endtask

task apb_read(input [15:0] addr, output [31:0] data, output err);
  integer ticket;
  begin
    ticket = apb_push(1'b0, addr, 32'h0, 32'h0, APB_RAW, 0);
    apb_wait(ticket);
    data = apb_r_data[ticket%APB_Q];
    err = apb_r_err[ticket%APB_Q];
  end
endtask

task apb_read_ok(input [15:0] addr, output [31:0] data);
  reg err;
  begin
    apb_read(addr, data, err);
    if (err && !pass_abort) begin
      tb_fail($sformatf("read %h completed with PSLVERR", addr));
    end
  end
endtask
