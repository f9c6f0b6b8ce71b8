# Tiaki-TRG timing constraints

# Core clock, 96 MHz
create_clock -name clk -period 10.42 [get_ports clk]
set_clock_uncertainty -setup 0.25 [get_clocks clk]
set_clock_uncertainty -hold 0.10 [get_clocks clk]

# Find the asynchronous inputs
# The same constraints serve the top and each unit laid out alone. The reset is
# asynchronous only at the top, where it enters the reset synchronizer. Inside a
# unit it comes from that synchronizer and is timed like any other input.
set async_names {readout_i* pps_i busy_i}
if {![info exists ::env(DESIGN_NAME)] || $::env(DESIGN_NAME) eq "tk_top"} {
    lappend async_names rst_n
}
set async_inputs [get_ports -quiet $async_names]
set inputs [all_inputs -no_clocks]

# Drive and load the ports
set_driving_cell -lib_cell sg13g2_buf_4 -pin X $inputs
set_load 0.02 [all_outputs]

# Give the neighbours 30 percent of the cycle on each side
set_input_delay -max 3.10 -clock clk $inputs
set_input_delay -min 0.50 -clock clk $inputs
set_output_delay -max 3.10 -clock clk [all_outputs]
set_output_delay -min -0.50 -clock clk [all_outputs]

# Cut the asynchronous inputs
# The specification makes rst_n, readout_i, pps_i and busy_i asynchronous to
# clk. Each one enters through a two-flop synchronizer, so no path from them has
# a cycle to meet and only the synchronizer's own settling time counts.
if {[llength $async_inputs] > 0} {
    set_false_path -from $async_inputs
}
