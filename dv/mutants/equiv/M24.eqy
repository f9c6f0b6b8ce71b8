# M24: the weight macro word has 64 bits and a row uses 63 of them. Bit 63 is
# written but never read, so the copies may differ in that bit only.
#
# The nets are split to bits, so that bit 63 of the write data, of every macro
# word and of the read register stays out of the match while the rest is cut.

[options]
splitnets on

[gold]
read_slang -DTK_PROOF -I@ROOT@/rtl @ROOT@/rtl/tk_neuron_bank.v @ROOT@/rtl/tk_ram_sp.v @ROOT@/rtl/tk_secded_dec.v @ROOT@/rtl/tk_secded_enc.v @ROOT@/rtl/tk_tmr_reg.v @MODELS@/RM_IHPSG13_1P_64x64_c2_bm_bist.v @MODELS@/RM_IHPSG13_1P_512x64_c2_bm_bist.v --top tk_neuron_bank
prep -top tk_neuron_bank
flatten
memory_map
opt_clean

[gate]
read_slang -DTK_PROOF -I@ROOT@/rtl @GATE@ @ROOT@/rtl/tk_ram_sp.v @ROOT@/rtl/tk_secded_dec.v @ROOT@/rtl/tk_secded_enc.v @ROOT@/rtl/tk_tmr_reg.v @MODELS@/RM_IHPSG13_1P_64x64_c2_bm_bist.v @MODELS@/RM_IHPSG13_1P_512x64_c2_bm_bist.v --top tk_neuron_bank
prep -top tk_neuron_bank
flatten
memory_map
opt_clean

[match *]
nodefault
gold-nomatch /wdata_reg\[63\]/
gold-nomatch /.*\.u_macro\.(mem\[\d+\]|dout_reg)\[63\]/
gold-match /.*_reg(\[\d+\])?/
gold-match /.*\.u_macro\.mem\[\d+\]\[\d+\]/

[collect *]
group *

[strategy pdr]
use sby
engine abc pdr
timeout 600
