[options]
mode prove
depth 2

[engines]
smtbmc yices

[script]
read_slang -DTK_PROOF -I. tk_tmr_reg.v tk_fault_watch.v watchdog_progress_harness.sv --top watchdog_progress_harness
prep -top watchdog_progress_harness

[files]
rtl/tk_defs.vh
rtl/tk_tmr_reg.v
rtl/tk_fault_watch.v
formal/watchdog_progress/watchdog_progress_harness.sv
