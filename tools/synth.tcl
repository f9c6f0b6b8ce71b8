# Synthesis of the shipped build
#
# Words: output folder, constraints, synthesis margin constraints, least unit
# slack (ns), technology LEF, file list, expected macro counts (NAME:COUNT,..),
# the unit instances of the top (NAME,..), then the Liberty files with the
# macros last.

if {[llength $argv] < 9} {
    puts stderr "synth: expected OUT_DIR SDC MARGIN_SDC MIN_SLACK TECH_LEF FILE_LIST MACRO_COUNTS UNITS LIB.."
    exit 2
}
lassign $argv out_dir sdc_file margin_sdc min_slack tech_lef file_list macro_counts unit_list
set units [split $unit_list ,]
set libs [lrange $argv 8 end]
set top tk_top
file mkdir $out_dir
set netlist $out_dir/$top.v
file delete -force $netlist $out_dir/summary.rpt

# Read the libraries and the technology
foreach lib $libs {
    puts "synth: reading [file tail $lib]"
    read_liberty $lib
}
read_lef -tech $tech_lef

# Read the file list
set sources {}
set includes {}
set handle [open $file_list r]
foreach line [split [read $handle] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line]} {
        continue
    }
    if {[string match "+incdir+*" $line]} {
        lappend includes [string range $line 8 end]
    } else {
        lappend sources $line
    }
}
close $handle
puts "synth: [llength $sources] source files from $file_list"

# Store values as written, and keep the triplicated copies apart
set_design_rules -same_polarity -apart_behind_keeps
set_thread_count 4

set read_options [list -top $top]
foreach dir $includes {
    lappend read_options -include $dir
}
read_rtl {*}$read_options {*}$sources
read_sdc $sdc_file

# Estimate the layout as the OpenROAD flow builds it, with longer wires and a
# deeper clock tree than gatesyn assumes by default. With its own figures the
# build loads nets some 1.5 times lighter than the reports do, so paths through
# nets of high fan-out end up to a nanosecond short in the reports.
set_layout_estimate -figures {wires 1.5 wire_lag 0.7 latency_buffers 2.6 latency_growth 0.3}

# Build against the tighter setup uncertainty of the margin file, because
# gatesyn trades every picosecond of slack for area and keeps no margin of its
# own. Reading the sign-off constraints again after synthesis changes only the
# reports, which then time at the clock as it is.
read_sdc $margin_sdc
puts "synth: synthesizing $top with the margin of [file tail $margin_sdc]"
synthesize -removed $out_dir/removed.rpt
write_netlist $netlist

# Drop the build-only delay limit of the time tag, which read_sdc keeps
unset_path_exceptions -to [get_cells {u_counters.u_timetag.u_*.copy* u_counters.u_timetag.step_*}]
read_sdc $sdc_file

# Write the reports
puts "synth: writing reports"
report_results > $out_dir/results.rpt
report_cell_usage -flat > $out_dir/cells.rpt
report_design_area > $out_dir/area.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_tns -max > $out_dir/tns.rpt
report_checks -path_count 40 > $out_dir/paths.rpt
report_checks -format end -path_count 10000000 > $out_dir/endpoints.rpt
report_estimate -path_count 4 > $out_dir/estimate.rpt

set failures {}
proc fail {text} {
    global failures
    puts "synth: ERROR $text"
    lappend failures $text
}

# Read one figure from a report
proc figure {file key} {
    set handle [open $file r]
    set text [read $handle]
    close $handle
    if {[regexp -line "^$key (\\S+)" $text -> value]} {
        return $value
    }
    fail "no '$key' line in [file tail $file]"
    return "?"
}

set cells [figure $out_dir/results.rpt cells]
set registers [figure $out_dir/results.rpt registers]
set area [figure $out_dir/results.rpt area]
set wns [figure $out_dir/results.rpt "worst slack"]
set tns [figure $out_dir/results.rpt "total negative slack"]

# Count macros and flip-flops in the netlist, and the copies of each triplicated bit
puts "synth: counting macros and triplicated copies in [file tail $netlist]"
array set macros {}
array set copies {}
set flops 0
set handle [open $netlist r]
while {[gets $handle line] >= 0} {
    if {![regexp {^\s+(\S+)\s+\\?(\S+)\s+\($} $line -> cell name]} {
        continue
    }
    if {[string match "RM_IHPSG13_*" $cell]} {
        lappend macros($cell) $name
    } elseif {[string match "sg13g2_df*" $cell] || [string match "sg13g2_sdf*" $cell]} {
        incr flops
        if {[regexp {^(.*)copy[012]_reg(\[[0-9]+\])?(\$.*)?$} $name -> prefix bit]} {
            incr copies($prefix|$bit)
        }
    }
}
close $handle

# Check the macro counts
foreach item [split $macro_counts ,] {
    lassign [split $item :] cell expected
    set found [expr {[info exists macros($cell)] ? [llength $macros($cell)] : 0}]
    if {$found != $expected} {
        fail "$found instances of $cell, expected $expected"
    }
}

# Check that every triplicated bit kept three flip-flops
array set per_register {}
set bad_bits 0
foreach key [array names copies] {
    lassign [split $key |] prefix bit
    lappend per_register($prefix) $copies($key)
    if {$copies($key) != 3} {
        incr bad_bits
        if {$bad_bits <= 10} {
            fail "triplicated bit ${prefix}copy*_reg$bit has $copies($key) flip-flops"
        }
    }
}
if {$bad_bits > 10} {
    fail "[expr {$bad_bits - 10}] more triplicated bits without three flip-flops"
}
if {[array size copies] == 0} {
    fail "no triplicated register found in the netlist"
}

# Check why copy bits of the source have no flip-flop
set joined 0
set constant 0
set handle [open $out_dir/removed.rpt r]
while {[gets $handle line] >= 0} {
    set fields [split $line "\t"]
    if {[llength $fields] < 2 || ![string match "*copy?_reg*" [lindex $fields 0]]} {
        continue
    }
    switch -- [lindex $fields 1] {
        kept {}
        spare {
            incr joined
            if {$joined <= 10} {
                fail "copy bit [lindex $fields 0] was joined ([lindex $fields 2])"
            }
        }
        default {
            incr constant
        }
    }
}
close $handle

# Sort the endpoints by the unit instance that holds them. A unit inside a
# generate scope of the top (g_link[5].u_link_rx) counts as that unit, and every
# other endpoint, the ports included, as the glue of the top.
proc unit_of {pin units} {
    if {[string first / $pin] < 0} {
        return glue
    }
    set path [split [lindex [split $pin /] 0] .]
    foreach part [lrange $path 0 1] {
        regsub {\[[0-9]+\]$} $part {} part
        if {[lsearch -exact $units $part] >= 0} {
            return $part
        }
    }
    return glue
}

array set unit_worst {}
array set unit_failing {}
array set unit_count {}
set endpoints 0
set unparsed 0
set line_number 0
set handle [open $out_dir/endpoints.rpt r]
while {[gets $handle line] >= 0} {
    incr line_number
    if {[string trim $line] eq ""} {
        continue
    }
    if {![regexp {^Endpoint (\S+), slack (\S+)(, from (\S+))?$} $line -> pin slack -> from]
        || ![string is double -strict $slack]} {
        incr unparsed
        if {$unparsed <= 5} {
            fail "endpoints.rpt line $line_number cannot be parsed: $line"
        }
        continue
    }
    incr endpoints
    set unit [unit_of $pin $units]
    incr unit_count($unit)
    if {$slack < 0} {
        incr unit_failing($unit)
    }
    if {![info exists unit_worst($unit)] || $slack < [lindex $unit_worst($unit) 0]} {
        set unit_worst($unit) [list $slack $pin]
    }
}
close $handle
if {$unparsed > 5} {
    fail "[expr {$unparsed - 5}] more lines of endpoints.rpt cannot be parsed"
}
if {$endpoints == 0} {
    fail "no timed endpoint in endpoints.rpt"
}
foreach unit [concat $units glue] {
    if {![info exists unit_worst($unit)]} {
        fail "no timed endpoint of $unit in endpoints.rpt"
    }
}

# Write the worst path of every unit, and read its start point and logic levels
# back from the path report
set handle [open $out_dir/units.rpt w]
set unit_lines {}
foreach unit [concat $units glue] {
    if {![info exists unit_worst($unit)]} {
        continue
    }
    lassign $unit_worst($unit) slack pin
    if {[string first / $pin] < 0} {
        set target [get_ports $pin]
    } else {
        set target [get_pins -hierarchical $pin]
    }
    report_checks -to $target > $out_dir/path.tmp
    set path_handle [open $out_dir/path.tmp r]
    set path [read $path_handle]
    close $path_handle
    if {![regexp -line {^Startpoint (\S+?)(/CLK)?,} $path -> start]
        || ![regexp -line {^\s+(-?[0-9.]+)\s+slack } $path -> path_slack]} {
        fail "the worst path of $unit ($pin) cannot be parsed"
        set start ?
        set path_slack $slack
    } elseif {abs($path_slack - $slack) > 0.0005} {
        fail "the worst path of $unit has slack $path_slack, endpoints.rpt gives $slack"
    }
    set levels [regexp -all -line { -> } $path]
    if {[regexp {/CLK -> } $path]} {
        incr levels -1
    }
    set failing [expr {[info exists unit_failing($unit)] ? $unit_failing($unit) : 0}]
    regsub {/[A-Z]+$} $pin {} end
    lappend unit_lines [format "%-14s %9s %6d %7d/%-7d %s -> %s" $unit $slack $levels $failing \
        $unit_count($unit) $start $end]
    puts $handle "Unit $unit: worst slack $slack, $levels logic levels, $failing of $unit_count($unit) endpoints failing"
    puts $handle $path
    if {$slack < 0} {
        fail "$unit misses the clock by [expr {-$slack}] ns at $failing endpoints, worst from $start to $end"
    } elseif {$slack < $min_slack} {
        fail "$unit has $slack ns of slack, under the $min_slack ns required, worst from $start to $end"
    }
}
close $handle
file delete $out_dir/path.tmp
if {[string is double -strict $wns] && $wns < 0} {
    fail "the worst setup slack of $top is $wns ns"
}

# Print the summary
set handle [open $out_dir/summary.rpt w]
foreach channel [list stdout $handle] {
    puts $channel "synth summary of $top"
    puts $channel [format "  %-28s %s" "cells" $cells]
    puts $channel [format "  %-28s %s" "area (um2)" $area]
    puts $channel [format "  %-28s %s (%d flip-flop cells in the netlist)" "registers" $registers $flops]
    foreach cell [lsort [array names macros]] {
        puts $channel [format "  %-28s %d" "macros $cell" [llength $macros($cell)]]
    }
    puts $channel [format "  %-28s %s ns" "least unit slack allowed" $min_slack]
    puts $channel [format "  %-28s %s ns" "worst setup slack" $wns]
    puts $channel [format "  %-28s %s ns" "total negative slack" $tns]
    puts $channel [format "  %-28s %d registers, %d bits, %d without three flip-flops" "triplicated" \
        [array size per_register] [array size copies] $bad_bits]
    puts $channel [format "  %-28s %d joined, %d constant or unread" "copy bits without a cell" $joined $constant]
    puts $channel "  worst setup path by unit (unit, slack ns, levels, failing/endpoints, start -> end):"
    foreach line $unit_lines {
        puts $channel "    $line"
    }
}
close $handle

if {[llength $failures] > 0} {
    puts "synth: FAIL with [llength $failures] errors"
    exit 1
}
puts "synth: done, reports in $out_dir"
