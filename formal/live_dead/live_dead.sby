[options]
mode prove
depth 4

[engines]
smtbmc yices

[script]
read_slang -DTK_PROOF -I. tk_sync_2ff.v tk_sync_vote.v tk_tmr_reg.v tk_counters_count.v tk_timetag.v tk_counters.v live_dead_harness.sv --top live_dead_harness
prep -top live_dead_harness

[files]
rtl/tk_defs.vh
rtl/tk_sync_2ff.v
rtl/tk_sync_vote.v
rtl/tk_tmr_reg.v
rtl/tk_counters_count.v
rtl/tk_timetag.v
rtl/tk_counters.v
formal/live_dead/live_dead_harness.sv
