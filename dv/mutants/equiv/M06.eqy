# M06: track_reg is read only against the tracker stretchers' outputs, and the
# stretchers reset with it. No track reaches the condition stage in the cycle
# after reset, so both copies load the same track_reg from then on.
#
# Both copies start from the state that one reset cycle leaves. The tracker
# stretchers stay unmatched, so that the partitions that read track_reg hold
# their reset value.

[gold]
read_slang -DTK_PROOF -I@ROOT@/rtl @ROOT@/rtl/tk_coinc.v @ROOT@/rtl/tk_coinc_cond.v @ROOT@/rtl/tk_stretch.v @ROOT@/rtl/tk_tile_delay.v @ROOT@/rtl/tk_tower_delay.v @ROOT@/rtl/tk_trig_window.v @ROOT@/rtl/tk_fifo.v @ROOT@/rtl/tk_tmr_reg.v --top tk_coinc
prep -top tk_coinc
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[gate]
read_slang -DTK_PROOF -I@ROOT@/rtl @ROOT@/rtl/tk_coinc.v @GATE@ @ROOT@/rtl/tk_stretch.v @ROOT@/rtl/tk_tile_delay.v @ROOT@/rtl/tk_tower_delay.v @ROOT@/rtl/tk_trig_window.v @ROOT@/rtl/tk_fifo.v @ROOT@/rtl/tk_tmr_reg.v --top tk_coinc
prep -top tk_coinc
flatten
memory_map
opt_clean
sim -clock clk -resetn rst_n -rstlen 1 -n 1 -w

[match *]
nodefault
gold-nomatch u_cond.track_reg
gold-nomatch u_stretch_tkr.stretched_reg
gold-match *_reg

[strategy pdr]
use sby
engine abc pdr
timeout 600
