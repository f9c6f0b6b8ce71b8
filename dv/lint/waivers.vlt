`verilator_config
// Lint waivers for the shipped and proof builds, one reason each

// The health monitor and the configuration unit drive nothing that must read
// unknown while they settle, so their settle bits have no reader.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tk_top.v" -match "*'unit_settle'*"

// The configuration unit's triplet mismatch flag has no reader until the upset
// counts at the top level take it.
lint_off -rule UNUSEDSIGNAL -file "*rtl/tk_top.v" -match "*'cfg_tmr_mismatch'*"
