# Synthesis margin

# Synthesis sizes every path to just meet the clock of its own layout estimate,
# and the reports of make synth time the netlist with ideal clocks and wires
# taken from the area of the die, so their slack strays from that aim path by
# path. Build for 1.00 ns beyond the setup uncertainty of tk_top.sdc, so that
# units keep the 0.5 ns that make synth asks for at 10.42 ns. The reports and
# the layout use tk_top.sdc alone.
set_clock_uncertainty -setup 1.25 [get_clocks clk]

# Time tag
# Synthesis builds the time tag's 28-bit sums and compares as ripple chains,
# because its own estimate has them meet the clock, and the reports then find
# them about 0.7 ns short of it. Build the paths into its registers for 2.00 ns
# less, so that their carries get a wider network. synth.tcl drops this margin
# again before the reports.
set_path_margin 2.0 -to [get_cells {u_counters.u_timetag.u_*.copy*}]
