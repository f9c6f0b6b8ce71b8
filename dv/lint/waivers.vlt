`verilator_config
// Lint waivers for the shipped and proof builds, one reason each

// The health monitor and the configuration unit drive nothing that must read
// unknown while they settle, so their settle bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tk_top.v" -match "*'unit_settle'*"

