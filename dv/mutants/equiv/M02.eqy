# M02: s1_first_reg only selects the neural ring slots that stage 2 takes while
# s1_valid is set, which is the cycle after a pop loaded it. The register, the
# valid copies and the window select between them and stage 2 are left unmatched
# so that the proof sees them together.

[gold]
read_verilog -sv -I@ROOT@/rtl @ROOT@/rtl/tk_trigger.v @ROOT@/rtl/tk_trigger_neural.v @ROOT@/rtl/tk_trigger_deadtime.v @ROOT@/rtl/tk_trigger_engines.v @ROOT@/rtl/tk_fifo.v @ROOT@/rtl/tk_tmr_reg.v @ROOT@/rtl/tk_sync_2ff.v @ROOT@/rtl/tk_secded_enc.v @ROOT@/rtl/tk_secded_dec.v
prep -top tk_trigger
memory_map
flatten

[gate]
read_verilog -sv -I@ROOT@/rtl @GATE@ @ROOT@/rtl/tk_trigger_neural.v @ROOT@/rtl/tk_trigger_deadtime.v @ROOT@/rtl/tk_trigger_engines.v @ROOT@/rtl/tk_fifo.v @ROOT@/rtl/tk_tmr_reg.v @ROOT@/rtl/tk_sync_2ff.v @ROOT@/rtl/tk_secded_enc.v @ROOT@/rtl/tk_secded_dec.v
prep -top tk_trigger
memory_map
flatten

[match *]
gold-nomatch s1_first_reg
gold-nomatch u_s1_valid.*
gold-nomatch s1_valid
gold-nomatch u_s2_valid.d_i
gold-nomatch u_s2_valid.copy_next
gold-nomatch u_neural.first_i
gold-nomatch u_neural.offset
gold-nomatch u_neural.window_word
gold-nomatch u_neural.neural_o
gold-nomatch u_neural.flags_o
gold-nomatch window_neural
gold-nomatch window_nn_flags

[strategy sat]
use sat
depth 4

[strategy sby]
use sby
depth 4
engine smtbmc
