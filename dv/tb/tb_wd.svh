// Watchdog, fault log and safe mode checks of the testbench

`ifdef TB_STUCK_FRONT
`include "tb_stuck_front.svh"
`else
localparam [15:0] STUCK_UNITS_FRONT = 16'h0;
`endif
`ifdef TB_STUCK_BACK
`include "tb_stuck_back.svh"
`else
localparam [15:0] STUCK_UNITS_BACK = 16'h0;
`endif
`ifdef TB_STUCK_CFG
`include "tb_stuck_cfg.svh"
`else
localparam [15:0] STUCK_UNITS_CFG = 16'h0;
`endif

localparam WD_MAX = 64;

// Expected fault log, read back after the case
integer wd_fault_unit[0:WD_MAX-1];
integer wd_fault_cause[0:WD_MAX-1];
reg [63:0] wd_fault_tag[0:WD_MAX-1];
integer wd_fault_late[0:WD_MAX-1];
integer wd_fault_count;
integer wd_faults_dropped;
reg wd_faults_checked;

// Interrupt window
reg wd_irq_checked;
integer wd_irq_from;
integer wd_irq_late;
reg wd_reading;

// Cut messages
integer wd_cut_event[0:WD_MAX-1];
integer wd_cut_words[0:WD_MAX-1];
reg [31:0] wd_cut_close[0:WD_MAX-1];
integer wd_cut_count;
integer wd_cut_seen;
integer wd_words;
reg [31:0] wd_word1;

// Counter and time tag snapshots in the timed phase
integer wd_snap_cycle[0:WD_MAX-1];
reg [63:0] wd_snap_tag[0:WD_MAX-1];
integer wd_snap_ticket[0:WD_MAX-1];
integer wd_snap_count;
integer wd_snap_next;
integer wd_snap_done;

// Stuck-state hooks
reg wd_stuck_due;
integer wd_stuck_unit;

task wd_setup;
  begin
    wd_fault_count = 0;
    wd_faults_dropped = 0;
    wd_faults_checked = 1'b0;
    wd_irq_checked = 1'b0;
    wd_irq_from = -1;
    wd_irq_late = 0;
    wd_reading = 1'b0;
    wd_cut_count = 0;
    wd_cut_seen = 0;
    wd_words = 0;
    wd_snap_count = 0;
    wd_snap_next = 0;
    wd_snap_done = 0;
    wd_stuck_due = 1'b0;
  end
endtask

function wd_expect_word(input [8*64-1:0] word);
  begin
    wd_expect_word = (word == "wd_reset" || word == "fault" || word == "faults" || word == "irq" ||
                      word == "cut" || word == "snap");
  end
endfunction

// Parse one watchdog line of the expected file
task wd_expect_line(input integer line_number);
  integer items;
  integer a;
  integer b;
  integer c;
  reg [8*64-1:0] word;
  reg [63:0] tag;
  begin
    word = 0;
    items = $sscanf(line, "%s", word);
    if (word == "wd_reset") begin
      items = $sscanf(line, "%s %d %d %d", word, a, b, c);
      if (items != 4) tb_fail($sformatf("expected file line %0d: bad wd_reset line", line_number));
      local_expect(a, b, c);
    end else if (word == "fault") begin
      items = $sscanf(line, "%s %d %d %h %d", word, a, b, tag, c);
      if (items != 5 || wd_fault_count >= WD_MAX) begin
        tb_fail($sformatf("expected file line %0d: bad fault line", line_number));
      end
      wd_fault_unit[wd_fault_count] = a;
      wd_fault_cause[wd_fault_count] = b;
      wd_fault_tag[wd_fault_count] = tag;
      wd_fault_late[wd_fault_count] = c;
      wd_fault_count = wd_fault_count + 1;
    end else if (word == "faults") begin
      items = $sscanf(line, "%s %d %d", word, a, b);
      if (items != 3 || a != wd_fault_count) begin
        tb_fail($sformatf("expected file line %0d: bad faults line", line_number));
      end
      wd_faults_dropped = b;
      wd_faults_checked = 1'b1;
    end else if (word == "irq") begin
      items = $sscanf(line, "%s %d %d", word, a, b);
      if (items != 3) tb_fail($sformatf("expected file line %0d: bad irq line", line_number));
      wd_irq_checked = 1'b1;
      wd_irq_from = a;
      wd_irq_late = b;
    end else if (word == "cut") begin
      items = $sscanf(line, "%s %d %d %h", word, a, b, tag);
      if (items != 4 || wd_cut_count >= WD_MAX) begin
        tb_fail($sformatf("expected file line %0d: bad cut line", line_number));
      end
      wd_cut_event[wd_cut_count] = a;
      wd_cut_words[wd_cut_count] = b;
      wd_cut_close[wd_cut_count] = tag[31:0];
      wd_cut_count = wd_cut_count + 1;
      allow_cut = 1'b1;
    end else if (word == "snap") begin
      items = $sscanf(line, "%s %d %h", word, a, tag);
      if (items != 3 || wd_snap_count >= WD_MAX) begin
        tb_fail($sformatf("expected file line %0d: bad snap line", line_number));
      end
      wd_snap_cycle[wd_snap_count] = a;
      wd_snap_tag[wd_snap_count] = tag;
      wd_snap_count = wd_snap_count + 1;
    end
  end
endtask

// Apply a timed hb or stuck command
task wd_apply_timed(input integer now);
  integer items;
  integer c;
  integer a;
  reg [8*64-1:0] word;
  reg [8*64-1:0] kind;
  reg [8*64-1:0] level;
  begin
    level = 0;

    // Scan the level on its own, because Verilator returns -1 when the line ends first
    items = $sscanf(timed_line, "%s %d %s %d", word, c, kind, a);
    if (kind == "hb") items = $sscanf(timed_line, "%s %d %s %d %s", word, c, kind, a, level);
    if (kind == "hb" && items == 5) begin
      if (level == "high") heartbeat_force(a, 1);
      else if (level == "low") heartbeat_force(a, 0);
      else if (level == "free") heartbeat_force(a, 2);
      else tb_fail($sformatf("stimulus line %0d: bad hb command", stim_line_number));
      if (level == "low") local_prepare(a, now);
      $display("[%0d] heartbeat of unit %0d %0s", now, a, level);
    end else if (kind == "stuck" && items == 4) begin
      wd_stuck_unit = a;
      wd_stuck_due = 1'b1;
    end else begin
      tb_fail($sformatf("stimulus line %0d: bad %0s command", stim_line_number, kind));
    end
  end
endtask

// Call the stuck-state hook of a unit between clock edges
always @(negedge clk) begin
  if (wd_stuck_due) begin
    wd_stuck_due = 1'b0;
    $display("[%0d] stuck state forced into unit %0d", cyc, wd_stuck_unit);

    // The triplet checkers see the forced copies change with no load, so assertions
    // are off while the hook forces them and for the next three edges after it
`ifndef TB_SYSTF
    $assertoff;
`endif
    if (wd_stuck_unit < 0 || wd_stuck_unit > 15) begin
      tb_fail($sformatf("no unit %0d", wd_stuck_unit));
`ifdef TB_STUCK_FRONT
    end else if (STUCK_UNITS_FRONT[wd_stuck_unit]) begin
      stuck_force_front(wd_stuck_unit);
`endif
`ifdef TB_STUCK_BACK
    end else if (STUCK_UNITS_BACK[wd_stuck_unit]) begin
      stuck_force_back(wd_stuck_unit);
`endif
`ifdef TB_STUCK_CFG
    end else if (STUCK_UNITS_CFG[wd_stuck_unit]) begin
      stuck_force_cfg(wd_stuck_unit);
`endif
    end else begin
      tb_fail($sformatf("no stuck-state hook for unit %0d", wd_stuck_unit));
    end

`ifndef TB_SYSTF
    $assertoff;
`endif
    force_hold = 3;
  end
end

// Start the snapshot accesses in their cycles
task wd_drive(input integer now);
  integer ticket;
  begin
    if (timed_go && wd_snap_next < wd_snap_count && wd_snap_cycle[wd_snap_next] <= now) begin
      wd_snap_ticket[wd_snap_next] = apb_push(1'b1, `TK_REG_CNT_SNAP, 32'h1, 32'h0, APB_W_OK, now);
      ticket = apb_push(1'b0, `TK_REG_ELAPSED_LO, 32'h0, 32'h0, APB_RAW, now);
      ticket = apb_push(1'b0, `TK_REG_LIVE_LO, 32'h0, 32'h0, APB_RAW, now);
      ticket = apb_push(1'b0, `TK_REG_DEAD_LO, 32'h0, 32'h0, APB_RAW, now);
      ticket = apb_push(1'b0, `TK_REG_TIME_LO, 32'h0, 32'h0, APB_RAW, now);
      ticket = apb_push(1'b0, `TK_REG_TIME_HI, 32'h0, 32'h0, APB_RAW, now);
      wd_snap_next = wd_snap_next + 1;
    end
  end
endtask

// Check one snapshot once its five reads are back
task wd_snap_check(input integer index);
  integer base;
  integer elapsed;
  integer expected_dead;
  reg [31:0] live;
  reg [31:0] dead;
  reg [63:0] tag;
  reg [63:0] want;
  begin
    base = wd_snap_ticket[index];
    elapsed = apb_r_data[(base+1)%APB_Q];
    live = apb_r_data[(base+2)%APB_Q];
    dead = apb_r_data[(base+3)%APB_Q];
    tag = {apb_r_data[(base+5)%APB_Q][15:0], apb_r_data[(base+4)%APB_Q]};
    want = wd_snap_tag[index] + (elapsed - wd_snap_cycle[index]);
    if (elapsed < apb_r_setup[base%APB_Q] || elapsed > apb_r_done[base%APB_Q]) begin
      tb_fail($sformatf("snapshot ELAPSED %0d outside its write, cycles %0d to %0d", elapsed,
                        apb_r_setup[base%APB_Q], apb_r_done[base%APB_Q]));
    end
    if (live + dead !== elapsed) begin
      tb_fail($sformatf("snapshot in cycle %0d: LIVE %0d + DEAD %0d != ELAPSED %0d", elapsed, live,
                        dead, elapsed));
    end
    if (tag !== want) begin
      tb_fail($sformatf("snapshot in cycle %0d: time tag %h, expected %h", elapsed, tag, want));
    end
    if (!invariant_only) begin
      expected_dead = dead_between(snap_elapsed[0], elapsed);
      if (dead - snap_dead[0][31:0] !== expected_dead) begin
        tb_fail($sformatf("snapshot in cycle %0d: DEAD grew by %0d since origin, expected %0d",
                          elapsed, dead - snap_dead[0][31:0], expected_dead));
      end
    end
    $display("[%0d] snapshot in cycle %0d: LIVE %0d DEAD %0d time tag %h", cyc, elapsed, live, dead,
             tag);
  end
endtask

// Follow the interrupt, cut messages and snapshots at the end of each cycle
task wd_monitor(input integer now);
  integer i;
  reg match;
  begin
    if (timed_go && now >= origin_cycle && wd_irq_checked && !wd_reading) begin
      if (fault_irq_o === 1'bx) begin
        tb_fail($sformatf("fault_irq_o unknown in cycle %0d", now));
      end else if ((wd_irq_from < 0 || now < wd_irq_from) && fault_irq_o !== 1'b0) begin
        tb_fail($sformatf("fault_irq_o high in cycle %0d", now));
      end else if (wd_irq_from >= 0 && now >= wd_irq_from + wd_irq_late && fault_irq_o !== 1'b1) begin
        tb_fail($sformatf("fault_irq_o low in cycle %0d with faults logged", now));
      end
    end

    if (m_axis_tvalid === 1'b1 && m_axis_tready === 1'b1) begin
      wd_words = wd_words + 1;
      if (wd_words == 2) wd_word1 = m_axis_tdata;
      if (m_axis_tlast === 1'b1) begin
        match = (wd_cut_seen < wd_cut_count && wd_words - 1 == wd_cut_words[wd_cut_seen] &&
                 m_axis_tdata === wd_cut_close[wd_cut_seen]);
        if (match) begin
          if (wd_words < 3 || wd_word1 !== wd_cut_event[wd_cut_seen]) begin
            tb_fail($sformatf("cut message in cycle %0d is not event %0d", now,
                              wd_cut_event[wd_cut_seen]));
          end
          $display("[%0d] message of event %0d cut after %0d words as expected", now,
                   wd_cut_event[wd_cut_seen], wd_words - 1);
          wd_cut_seen = wd_cut_seen + 1;
        end else if (wd_words != 8) begin
          tb_fail($sformatf("message closed after %0d words in cycle %0d with %h%0s", wd_words - 1,
                            now, m_axis_tdata, wd_cut_seen < wd_cut_count ?
                            $sformatf(", expected a cut after %0d words closed with %h",
                                      wd_cut_words[wd_cut_seen], wd_cut_close[wd_cut_seen]) : ""));
        end
        wd_words = 0;
      end
    end

    while (wd_snap_done < wd_snap_next && apb_head > wd_snap_ticket[wd_snap_done] + 5) begin
      wd_snap_check(wd_snap_done);
      wd_snap_done = wd_snap_done + 1;
    end
  end
endtask

// Read the fault log back entry by entry
task wd_final;
  integer i;
  reg [31:0] value;
  reg [31:0] resets;
  reg [63:0] tag;
  begin
    if (wd_snap_done != wd_snap_count) begin
      tb_fail($sformatf("%0d of %0d snapshots taken", wd_snap_done, wd_snap_count));
    end
    if (wd_cut_seen != wd_cut_count) begin
      tb_fail($sformatf("%0d of %0d expected cut messages seen", wd_cut_seen, wd_cut_count));
    end
    if (wd_faults_checked) begin
      wd_reading = 1'b1;
      apb_read_ok(`TK_REG_FAULT_STATUS, value);
      apb_read_ok(`TK_REG_WD_RESETS, resets);
      $display("[%0d] fault log: FAULT_STATUS %h, WD_RESETS %h", cyc, value, resets);
      if (value[5:0] != wd_fault_count || value[31:16] != wd_faults_dropped) begin
        tb_fail($sformatf("fault log holds %0d entries with %0d dropped, expected %0d and %0d",
                          value[5:0], value[31:16], wd_fault_count, wd_faults_dropped));
      end
      for (i = 0; i < wd_fault_count; i = i + 1) begin
        apb_read_ok(`TK_REG_FAULT_HEAD, value);
        apb_read_ok(`TK_REG_FAULT_TIME_LO, tag[31:0]);
        apb_read_ok(`TK_REG_FAULT_TIME_HI, resets);
        tag[63:32] = {16'h0, resets[15:0]};
        $display("[%0d] fault entry %0d: unit %0d cause %0d time tag %h", cyc, i, value[3:0],
                 value[11:8], tag);
        if (!value[31] || value[3:0] != wd_fault_unit[i] || value[11:8] != wd_fault_cause[i]) begin
          tb_fail($sformatf("fault entry %0d: FAULT_HEAD %h, expected unit %0d cause %0d", i, value,
                            wd_fault_unit[i], wd_fault_cause[i]));
        end
        if (tag < wd_fault_tag[i] || tag > wd_fault_tag[i] + wd_fault_late[i]) begin
          tb_fail($sformatf("fault entry %0d: time tag %h, expected %h%0s", i, tag, wd_fault_tag[i],
                            wd_fault_late[i] > 0 ? $sformatf(" to %h", wd_fault_tag[i] +
                                                             wd_fault_late[i]) : ""));
        end
        apb_write(`TK_REG_FAULT_POP, 32'h0, APB_W_OK);
      end
      apb_read_ok(`TK_REG_FAULT_STATUS, value);
      if (value[5:0] != 0) begin
        tb_fail($sformatf("fault log holds %0d entries after the expected ones", value[5:0]));
      end
      apb_read_ok(`TK_REG_FAULT_HEAD, value);
      if (value !== 32'd0) tb_fail($sformatf("FAULT_HEAD %h on an empty log, expected 0", value));
      wait_cycles(2);
      if (fault_irq_o !== 1'b0) tb_fail("fault_irq_o high with the fault log empty");
      $display("[%0d] %0d fault entries read back as expected", cyc, wd_fault_count);
    end
  end
endtask
