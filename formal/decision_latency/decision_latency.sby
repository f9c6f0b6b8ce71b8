[options]
mode prove
depth 1

[engines]
smtbmc bitwuzla

[script]
read_slang -DTK_PROOF -I. tk_fifo.v tk_secded_dec.v tk_secded_enc.v tk_sync_2ff.v tk_sync_vote.v tk_tmr_reg.v tk_trigger.v tk_trigger_deadtime.v tk_trigger_engines.v tk_trigger_neural.v trigger_harness.sv --top trigger_harness -G PART=2 -G FLIGHT_DEPTH=8 -G LATENCY_MIN=12 -G LATENCY_MAX=20 -G WINDOW_MAX=5
prep -top trigger_harness
memory_map

[files]
rtl/tk_defs.vh
rtl/tk_secded_width.vh
rtl/tk_fifo.v
rtl/tk_secded_dec.v
rtl/tk_secded_enc.v
rtl/tk_sync_2ff.v
rtl/tk_sync_vote.v
rtl/tk_tmr_reg.v
rtl/tk_trigger.v
rtl/tk_trigger_deadtime.v
rtl/tk_trigger_engines.v
rtl/tk_trigger_neural.v
formal/common/trigger_harness.sv
