# Synthesis margin

# Synthesis sizes every path to just meet the clock of its own layout estimate,
# and the reports of make synth time the netlist with ideal clocks and wires
# taken from the area of the die, so their slack strays from that aim path by
# path. Build for 1.00 ns beyond the setup uncertainty of tk_top.sdc, so that
# units keep the 0.5 ns that make synth asks for at 10.42 ns. The reports and
# the layout use tk_top.sdc alone. Its limits on the asynchronous inputs leave
# out the clock latency and with it this uncertainty, which they do not need,
# because each of those paths holds at most one gate.
set_clock_uncertainty -setup 1.25 [get_clocks clk]

# Time tag
# Synthesis builds the time tag's 28-bit sums and compares as ripple chains,
# because its own estimate has them meet the clock, and the reports then find
# them about 0.7 ns short of it. Limit the paths into its registers to 2.00 ns
# under the period, so that their carries get a wider network. The setup
# uncertainty above still counts against the limit. synth.tcl drops it again
# before the reports.
set_max_delay 8.42 -to [get_cells {u_counters.u_timetag.u_*.copy* u_counters.u_timetag.step_*}]
