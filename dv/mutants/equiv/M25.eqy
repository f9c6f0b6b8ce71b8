# M25: run_reg takes its reset value on a reset or a local reset, and both
# clear the synchronizer too. The filter therefore sees a low level in the
# next cycle, and run_reg restarts from zero in both copies.
#
# Both copies start from the state that one reset cycle leaves. The
# synchronizer stays unmatched, so that the partitions of the filters hold
# its reset value, and a kept buffer keeps the level output from cutting it.

[gold]
read_slang -DTK_PROOF -I@ROOT@/rtl @ROOT@/rtl/tk_input_cond.v @ROOT@/rtl/tk_ro_filter.v @ROOT@/rtl/tk_ab_merge.v @ROOT@/rtl/tk_sync_2ff.v @ROOT@/rtl/tk_tmr_reg.v --top tk_input_cond
prep -top tk_input_cond
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
insbuf w:ro_level_o
setattr -set keep 1 t:$_BUF_

[gate]
read_slang -DTK_PROOF -I@ROOT@/rtl @ROOT@/rtl/tk_input_cond.v @GATE@ @ROOT@/rtl/tk_ab_merge.v @ROOT@/rtl/tk_sync_2ff.v @ROOT@/rtl/tk_tmr_reg.v --top tk_input_cond
prep -top tk_input_cond
flatten
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w
insbuf w:ro_level_o
setattr -set keep 1 t:$_BUF_

[match *]
nodefault
gold-nomatch *.run_reg
gold-nomatch u_sync.*
gold-match *_reg

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
timeout 600
