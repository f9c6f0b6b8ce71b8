// Stuck-state hooks of the front-end and neural units

localparam [15:0] STUCK_UNITS_FRONT = 16'h007F;

// Link receiver pushed out of step with the other receivers
localparam integer STUCK_FRONT_LINK = 5;

reg [15:0] stuck_front_value;

task stuck_force_front(input integer unit);
  begin
    // Silence the checkers while the copies are forced and for two frame periods after, because
    // a forced triplet breaks the load rule of its own checker, and a receiver pushed out of
    // step spaces its frame strobes unevenly once
    @(negedge clk);
    $assertoff;
    case (unit)
      // Conditioner step ring without its token
      `TK_UNIT_COND: begin
        stuck_front_value = 16'h0000;
        force dut.u_input_cond.u_ring.copy0_reg = stuck_front_value;
        force dut.u_input_cond.u_ring.copy1_reg = stuck_front_value;
        force dut.u_input_cond.u_ring.copy2_reg = stuck_front_value;
      end

      // One byte-slot counter half a frame away from the others
      `TK_UNIT_LINK: begin
        stuck_front_value = {13'd0, dut.g_link[STUCK_FRONT_LINK].u_link_rx.slot_reg ^ 3'd4};
        force dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy0_reg = stuck_front_value[2:0];
        force dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy1_reg = stuck_front_value[2:0];
        force dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy2_reg = stuck_front_value[2:0];
      end

      // Sweep pointer and phase half a sweep away from the time base
      `TK_UNIT_HEALTH: begin
        stuck_front_value = dut.u_health_mon.sweep ^ 16'h8080;
        force dut.u_health_mon.u_sweep.copy0_reg = stuck_front_value;
        force dut.u_health_mon.u_sweep.copy1_reg = stuck_front_value;
        force dut.u_health_mon.u_sweep.copy2_reg = stuck_front_value;
      end

      // Window control in its re-arm cycle with cycles still left
      `TK_UNIT_COINC: begin
        stuck_front_value = {10'd0, 1'b1, 5'd1};
        force dut.u_coinc.u_window.u_control.copy0_reg = stuck_front_value[5:0];
        force dut.u_coinc.u_window.u_control.copy1_reg = stuck_front_value[5:0];
        force dut.u_coinc.u_window.u_control.copy2_reg = stuck_front_value[5:0];
      end

      // Tick sequencers half a tick away from the time base
      `TK_UNIT_SPIKE: begin
        stuck_front_value = {12'd0, dut.u_spike_enc.phase ^ 4'h8};
        force dut.u_spike_enc.u_phase.copy0_reg = stuck_front_value[3:0];
        force dut.u_spike_enc.u_phase.copy1_reg = stuck_front_value[3:0];
        force dut.u_spike_enc.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      `TK_UNIT_L1: begin
        stuck_front_value = {12'd0, dut.u_neuron_l1.phase ^ 4'h8};
        force dut.u_neuron_l1.u_phase.copy0_reg = stuck_front_value[3:0];
        force dut.u_neuron_l1.u_phase.copy1_reg = stuck_front_value[3:0];
        force dut.u_neuron_l1.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      `TK_UNIT_L2: begin
        stuck_front_value = {12'd0, dut.u_neuron_l2.phase ^ 4'h8};
        force dut.u_neuron_l2.u_phase.copy0_reg = stuck_front_value[3:0];
        force dut.u_neuron_l2.u_phase.copy1_reg = stuck_front_value[3:0];
        force dut.u_neuron_l2.u_phase.copy2_reg = stuck_front_value[3:0];
      end
      default: $display("stuck_force_front: unit %0d is not a front-end unit", unit);
    endcase

    // Release after one edge, the copies keep the value
    @(negedge clk);
    case (unit)
      `TK_UNIT_COND: begin
        release dut.u_input_cond.u_ring.copy0_reg;
        release dut.u_input_cond.u_ring.copy1_reg;
        release dut.u_input_cond.u_ring.copy2_reg;
      end
      `TK_UNIT_LINK: begin
        release dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy0_reg;
        release dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy1_reg;
        release dut.g_link[STUCK_FRONT_LINK].u_link_rx.u_slot.copy2_reg;
      end
      `TK_UNIT_HEALTH: begin
        release dut.u_health_mon.u_sweep.copy0_reg;
        release dut.u_health_mon.u_sweep.copy1_reg;
        release dut.u_health_mon.u_sweep.copy2_reg;
      end
      `TK_UNIT_COINC: begin
        release dut.u_coinc.u_window.u_control.copy0_reg;
        release dut.u_coinc.u_window.u_control.copy1_reg;
        release dut.u_coinc.u_window.u_control.copy2_reg;
      end
      `TK_UNIT_SPIKE: begin
        release dut.u_spike_enc.u_phase.copy0_reg;
        release dut.u_spike_enc.u_phase.copy1_reg;
        release dut.u_spike_enc.u_phase.copy2_reg;
      end
      `TK_UNIT_L1: begin
        release dut.u_neuron_l1.u_phase.copy0_reg;
        release dut.u_neuron_l1.u_phase.copy1_reg;
        release dut.u_neuron_l1.u_phase.copy2_reg;
      end
      `TK_UNIT_L2: begin
        release dut.u_neuron_l2.u_phase.copy0_reg;
        release dut.u_neuron_l2.u_phase.copy1_reg;
        release dut.u_neuron_l2.u_phase.copy2_reg;
      end
      default: ;
    endcase
    repeat (2 * `TK_FRAME_LEN) @(negedge clk);
    $asserton;
  end
endtask
