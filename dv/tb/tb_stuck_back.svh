// Stuck-state hooks of the trigger, event output and counters units

localparam [15:0] STUCK_UNITS_BACK = 16'h0680;

// Bit positions in the triplets that the hooks overwrite
localparam STUCK_DT_W = `TK_DEADTIME_W;
localparam STUCK_SPACING_LSB = `TK_TAG_SEC_W;
localparam STUCK_SPACING_W = `TK_TAG_CYC_W + 1;
localparam STUCK_SEEN_BIT = STUCK_SPACING_LSB + STUCK_SPACING_W + 1;
localparam STUCK_IDLE_WAIT = 100000;

// Each hook writes all three copies at a falling edge, so the flops load
// their own next state from the illegal value at the rising edge. The unit
// holds it and stops beating until its local reset clears it.
task stuck_force_back(input integer unit);
  reg [2*STUCK_DT_W+1:0] deadtime_word;
  reg [`TK_TAG_SEC_W+STUCK_SPACING_W+3:0] control_word;
  integer waited;
  begin
    case (unit)
      `TK_UNIT_TRIGGER: begin
        // Put a deadtime count of 0xFFFF above a load of 0
        @(negedge clk);
        deadtime_word = dut.u_trigger.u_deadtime.u_control.copy0_reg;
        deadtime_word[2*STUCK_DT_W+1:2] = {{STUCK_DT_W{1'b0}}, {STUCK_DT_W{1'b1}}};
        dut.u_trigger.u_deadtime.u_control.copy0_reg = deadtime_word;
        dut.u_trigger.u_deadtime.u_control.copy1_reg = deadtime_word;
        dut.u_trigger.u_deadtime.u_control.copy2_reg = deadtime_word;
        $display("stuck: trigger deadtime count 0xFFFF above its load 0");
      end

      `TK_UNIT_EVT_OUT: begin
        // Wait for an empty output register between messages, then set word index 5
        waited = 0;
        @(negedge clk);
        while ((dut.u_evt_out.in_progress || dut.u_evt_out.out_valid) &&
               waited < STUCK_IDLE_WAIT) begin
          @(negedge clk);
          waited = waited + 1;
        end
        if (waited == STUCK_IDLE_WAIT) $error("stuck: event output never idle");
        dut.u_evt_out.u_sequencer.copy0_reg = 3'd5;
        dut.u_evt_out.u_sequencer.copy1_reg = 3'd5;
        dut.u_evt_out.u_sequencer.copy2_reg = 3'd5;
        $display("stuck: event output word index 5 between messages after %0d cycles", waited);
      end

      `TK_UNIT_COUNT: begin
        // Mark the PPS spacing as having seen an edge while it reads zero
        @(negedge clk);
        control_word = dut.u_counters.u_timetag.u_control.copy0_reg;
        control_word[STUCK_SEEN_BIT] = 1'b1;
        control_word[STUCK_SPACING_LSB+:STUCK_SPACING_W] = {STUCK_SPACING_W{1'b0}};
        dut.u_counters.u_timetag.u_control.copy0_reg = control_word;
        dut.u_counters.u_timetag.u_control.copy1_reg = control_word;
        dut.u_counters.u_timetag.u_control.copy2_reg = control_word;
        $display("stuck: counters PPS spacing seen with spacing 0");
      end

      default: $error("stuck: unit %0d has no hook here", unit);
    endcase
  end
endtask
