# Wiring check of a routed unit in laypnr

source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc

# Count opens, dead ends, rings and joints by metal alone
set faults [check_wiring]
set handle [open $::env(REPORTS_DIR)/wiring.rpt w]
puts $handle "wiring_faults $faults"
close $handle
puts "wiring: $faults faults in $::env(DESIGN_NAME)"
