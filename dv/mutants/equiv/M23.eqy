# M23: s3_uncorr_reg is read only through the decision class and the count
# gate, and both are used only while s3_valid is set, which is the cycle after
# a load. The register, the valid copies and the signals between them and the
# decision registers are left unmatched so that the proof sees them together.

[gold]
read_verilog -sv -I@ROOT@/rtl @ROOT@/rtl/tk_trigger_engines.v @ROOT@/rtl/tk_tmr_reg.v
prep -top tk_trigger_engines
flatten

[gate]
read_verilog -sv -I@ROOT@/rtl @GATE@ @ROOT@/rtl/tk_tmr_reg.v
prep -top tk_trigger_engines
flatten

[match *]
gold-nomatch s3_uncorr_reg
gold-nomatch u_s3_valid.*
gold-nomatch s3_valid
gold-nomatch dead
gold-nomatch decision_class
gold-nomatch accept_next
gold-nomatch counted
gold-nomatch u_decision.d_i
gold-nomatch u_decision.copy_next

[strategy sby]
use sby
depth 4
engine smtbmc
