// Stuck-state hooks of the front-end and neural units

localparam [15:0] STUCK_UNITS_FRONT = 16'h007F;

// Link receiver pushed out of step with the other receivers
localparam integer STUCK_FRONT_LINK = 5;

reg [15:0] stuck_front_value;

// Write the stuck value into all three copies of the unit's triplet
task stuck_front_load(input integer unit);
  begin
    case (unit)
      `TK_UNIT_COND: begin
        dut.u_input_cond.u_ring.copy0_reg = stuck_front_value;
        dut.u_input_cond.u_ring.copy1_reg = stuck_front_value;
        dut.u_input_cond.u_ring.copy2_reg = stuck_front_value;
      end
      `TK_UNIT_LINK: begin
        dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy0_reg = stuck_front_value[2:0];
        dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy1_reg = stuck_front_value[2:0];
        dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy2_reg = stuck_front_value[2:0];
      end
      `TK_UNIT_HEALTH: begin
        dut.u_health_mon.u_sweep.copy0_reg = stuck_front_value;
        dut.u_health_mon.u_sweep.copy1_reg = stuck_front_value;
        dut.u_health_mon.u_sweep.copy2_reg = stuck_front_value;
      end
      `TK_UNIT_COINC: begin
        dut.u_coinc.u_window.u_control.copy0_reg = stuck_front_value[5:0];
        dut.u_coinc.u_window.u_control.copy1_reg = stuck_front_value[5:0];
        dut.u_coinc.u_window.u_control.copy2_reg = stuck_front_value[5:0];
      end
      `TK_UNIT_SPIKE: begin
        dut.u_spike_enc.u_phase.copy0_reg = stuck_front_value[3:0];
        dut.u_spike_enc.u_phase.copy1_reg = stuck_front_value[3:0];
        dut.u_spike_enc.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      `TK_UNIT_L1: begin
        dut.u_neuron_l1.u_phase.copy0_reg = stuck_front_value[3:0];
        dut.u_neuron_l1.u_phase.copy1_reg = stuck_front_value[3:0];
        dut.u_neuron_l1.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      `TK_UNIT_L2: begin
        dut.u_neuron_l2.u_phase.copy0_reg = stuck_front_value[3:0];
        dut.u_neuron_l2.u_phase.copy1_reg = stuck_front_value[3:0];
        dut.u_neuron_l2.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      default: ;
    endcase
  end
endtask

task stuck_force_front(input integer unit);
  begin
    // Silence the checkers while the copies are loaded and for two frame periods after, because
    // a loaded triplet breaks the load rule of its own checker, and a receiver pushed out of
    // step spaces its frame strobes unevenly once
    @(negedge clk);
    $assertoff;
    case (unit)
      // Conditioner step ring without its token
      `TK_UNIT_COND: stuck_front_value = 16'h0000;

      // One byte-slot counter half a frame away from the others
      `TK_UNIT_LINK:
      stuck_front_value = {13'd0, dut.g_link[STUCK_FRONT_LINK].u_link_rx.slot_reg ^ 3'd4};

      // Sweep pointer and phase half a sweep away from the time base
      `TK_UNIT_HEALTH: stuck_front_value = dut.u_health_mon.sweep ^ 16'h8080;

      // Window control in its re-arm cycle with cycles still left
      `TK_UNIT_COINC: stuck_front_value = {10'd0, 1'b1, 5'd1};

      // Tick sequencers half a tick away from the time base
      `TK_UNIT_SPIKE: stuck_front_value = {12'd0, dut.u_spike_enc.phase ^ 4'h8};
      `TK_UNIT_L1: stuck_front_value = {12'd0, dut.u_neuron_l1.phase ^ 4'h8};
      `TK_UNIT_L2: stuck_front_value = {12'd0, dut.u_neuron_l2.phase ^ 4'h8};
      default: $display("stuck_force_front: unit %0d is not a front-end unit", unit);
    endcase

    // Load the copies on two falling edges, so that they hold the value across one
    // rising edge before the flops load their own next state from it
    stuck_front_load(unit);
    @(negedge clk);
    stuck_front_load(unit);

    repeat (2 * `TK_FRAME_LEN) @(negedge clk);
    $asserton;
  end
endtask
