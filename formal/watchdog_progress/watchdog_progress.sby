[options]
mode prove
depth 16

[engines]
smtbmc yices

[script]
read_slang -DTK_PROOF -I. tk_tmr_reg.v tk_fifo.v tk_fault_watch.v tk_fault_mgr.v watchdog_progress_harness.sv --top watchdog_progress_harness
prep -top watchdog_progress_harness

[files]
rtl/tk_defs.vh
rtl/tk_tmr_reg.v
rtl/tk_fifo.v
rtl/tk_fault_watch.v
rtl/tk_fault_mgr.v
formal/watchdog_progress/watchdog_progress_harness.sv
