`verilator_config
// Lint waivers for the shipped and proof builds, one reason each

// The health monitor (bit 2), the configuration unit (8) and the counters (10)
// drive nothing that must read unknown while they settle, so their settle bits
// have no reader. The match lists those bits alone, so that a settle bit left
// unread by any other unit is still reported.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tk_top.v" -match "*'unit_settle'[10,8,2]"
