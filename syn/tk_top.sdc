# Tiaki-TRG timing constraints

# Core clock, 96 MHz
create_clock -name clk -period 10.42 [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Group the input ports
set async_names {rst_n readout_i[*] pps_i busy_i}
set sync_names {link_data_i[*] mission_time_i[*] mission_time_valid_i s_apb_psel s_apb_penable s_apb_pwrite s_apb_paddr[*] s_apb_pwdata[*] s_apb_pstrb[*] s_apb_pprot[*] m_axis_tready}
set async_inputs [get_ports $async_names]
set sync_inputs [get_ports $sync_names]

# Drive and load the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X [get_ports [concat $async_names $sync_names]]
set_load 0.02 [all_outputs]

# Give the neighbours 30 percent of the cycle on each side
set_input_delay -max 3.10 -clock clk $sync_inputs
set_input_delay -min 0.50 -clock clk $sync_inputs
set_output_delay -max 3.10 -clock clk [all_outputs]
set_output_delay -min -0.50 -clock clk [all_outputs]

# Give the asynchronous inputs the same figures
set_input_delay -max 3.10 -clock clk $async_inputs
set_input_delay -min 0.50 -clock clk $async_inputs

# Cut the asynchronous inputs
# The specification makes rst_n, readout_i, pps_i and busy_i asynchronous to
# clk. Each one enters through a two-flop synchronizer, so no path from them has
# a cycle to meet and only the synchronizer's own settling time counts.
set_false_path -from $async_inputs
