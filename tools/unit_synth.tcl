# Unit synthesis for the layout

if {[llength $argv] < 6} {
    puts stderr "unit_synth: expected OUT_DIR TOP SDC TECH_LEF FILE_LIST DEFINES PARAMS LIB.."
    exit 2
}
lassign $argv out_dir top sdc_file tech_lef file_list defines params
set libs [lrange $argv 7 end]
file mkdir $out_dir
file delete -force $out_dir/$top.v $out_dir/stages

# Read the libraries and the technology
foreach lib $libs {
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
    } elseif {[string match "+define+*" $line]} {
        lappend defines [string range $line 8 end]
    } elseif {![string match "-*" $line]} {
        lappend sources $line
    }
}
close $handle

# Keep the register polarity for the equivalence check
set_design_rules -same_polarity -apart_behind_keeps
set_thread_count [expr {[info exists ::env(PNR_CORES)] ? $::env(PNR_CORES) : 4}]

set read_options [list -top $top]
foreach dir $includes {
    lappend read_options -include $dir
}
foreach define [split $defines ,] {
    if {$define ne ""} {
        lappend read_options -define $define
    }
}
foreach param [split $params ,] {
    if {$param ne ""} {
        lappend read_options -parameter $param
    }
}
puts "unit_synth: $top with [llength $sources] files, defines '$defines', parameters '$params'"
read_rtl {*}$read_options {*}$sources
read_sdc $sdc_file

# Build the netlist and the stages for the equivalence check
synthesize -stages $out_dir/stages
write_netlist $out_dir/$top.v
report_results > $out_dir/results.rpt
report_memories > $out_dir/memories.rpt
report_worst_slack -max > $out_dir/wns.rpt
report_checks -path_count 5 > $out_dir/paths.rpt

set handle [open $out_dir/results.rpt r]
set results [read $handle]
close $handle
if {![regexp -line {^cells (\S+)} $results -> cells]} {
    puts "unit_synth: ERROR no cell count in results.rpt"
    exit 1
}
puts "unit_synth: $top has $cells cells, netlist $out_dir/$top.v"
