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

# Bound the asynchronous inputs
# rst_n, readout_i, pps_i and busy_i have no clock relation at the pin, so they
# carry no input delay and the limits below count from the pin itself. Each one
# reaches only its synchronizer, so its paths end at the first flop.
if {[llength $async_inputs] > 0} {
    set_input_delay 0.00 -clock clk $async_inputs

    # Limit the path from each pin to its first flop to 2.00 ns, about a fifth
    # of the cycle. The three copies of a voted synchronizer and the A and B
    # readouts of a tile then see an edge within 2 ns of each other, and the
    # pin rules of the specification, which count whole cycles from the pin,
    # hold. The clock latency is left out, because a unit laid out alone has
    # its own clock tree and not that of the top.
    set_max_delay 2.00 -ignore_clock_latency -from $async_inputs

    # Replace the hold check by a floor of 0 ns, because an asynchronous edge
    # has no hold relation to the clock. A hold check against the propagated
    # clock would have repair pad each net past the clock latency of the fast
    # corner, which takes most of the limit at the slow corner.
    set_min_delay 0.00 -ignore_clock_latency -from $async_inputs
}
