# Sign-off figures of a routed unit

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set_propagated_clock [all_clocks]

set report_file $::env(REPORTS_DIR)/signoff.rpt
set drc_file $::env(REPORTS_DIR)/signoff_drc.rpt
set async_file $::env(REPORTS_DIR)/signoff_async.json
file delete -force $report_file $drc_file $async_file

# Extract the routed wires
puts "signoff: extracting $::env(DESIGN_NAME)"
extract_parasitics -ext_model_file $::env(PLATFORM_DIR)/rcx_patterns.rules
write_spef $::env(RESULTS_DIR)/signoff.spef
read_spef $::env(RESULTS_DIR)/signoff.spef

# Count nets that carry no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
    if {[$net getSigType] ne "SIGNAL"} {
        continue
    }
    if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
        continue
    }
    if {[$net getWire] eq "NULL" || [$net getWire] eq ""} {
        incr unrouted
        if {$unrouted <= 10} {
            puts "signoff: unrouted net [$net getName]"
        }
    } else {
        incr routed
    }
}

# Count the macros by master
array set macros {}
foreach inst [[ord::get_db_block] getInsts] {
    set master [[$inst getMaster] getName]
    if {[string match "RM_IHPSG13_*" $master]} {
        incr macros($master)
    }
}

# Check the rules and the supply nets
drt::check_drc -output_file $drc_file
array set supply {}
foreach net {VDD VSS} {
    set supply($net) [expr {![catch {check_power_grid -net $net}]}]
}

# Time both corners
set handle [open $report_file w]
puts $handle "design $::env(DESIGN_NAME)"
foreach corner $::env(CORNERS) {
    puts $handle [format "setup %s %.3f" $corner [worst_slack -max -corner $corner]]
    puts $handle [format "hold %s %.3f" $corner [worst_slack -min -corner $corner]]
}
puts $handle "routed_nets $routed"
puts $handle "unrouted_nets $unrouted"
foreach net {VDD VSS} {
    puts $handle "supply_connected $net $supply($net)"
}
puts $handle "instances [llength [[ord::get_db_block] getInsts]]"
foreach master [lsort [array names macros]] {
    puts $handle "macro $master $macros($master)"
}
close $handle

# Keep the worst paths of each corner
foreach corner $::env(CORNERS) {
    report_checks -corner $corner -path_delay max -format full_clock_expanded \
        > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
    report_checks -corner $corner -path_delay min -format full_clock_expanded \
        > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}

# Keep every path from the asynchronous inputs
# The names follow tk_top.sdc. The paths of each corner and check go into one
# JSON file with the list of ports, so that a port without a timed path shows.
set async_names {readout_i* pps_i busy_i}
if {$::env(DESIGN_NAME) eq "tk_top"} {
    lappend async_names rst_n
}
set async_ports [get_ports -quiet $async_names]
set port_names {}
foreach port $async_ports {
    lappend port_names "\"[get_full_name $port]\""
}
set sections {}
if {[llength $async_ports] > 0} {
    foreach corner $::env(CORNERS) {
        foreach check {max min} {
            set part_file $::env(REPORTS_DIR)/signoff_async_part.json
            report_checks -from $async_ports -corner $corner -path_delay $check -format json \
                -group_path_count 100000 -endpoint_path_count 1 > $part_file
            set part_handle [open $part_file r]
            lappend sections "\"$corner $check\": [string trim [read $part_handle]]"
            close $part_handle
            file delete $part_file
        }
    }
}
set handle [open $async_file w]
puts $handle "\{\"design\": \"$::env(DESIGN_NAME)\","
puts $handle "\"ports\": \[[join $port_names {, }]\],"
puts $handle "\"paths\": \{[join $sections ",\n"]\}\}"
close $handle
puts "signoff: [llength $async_ports] asynchronous inputs in $async_file"
puts "signoff: figures in $report_file"
