[options]
mode prove

[engines]
abc pdr

[script]
read_slang -DTK_PROOF -I. tk_tmr_reg.v tmr_upset_harness.sv --top tmr_upset_harness
prep -top tmr_upset_harness
dffunmap
rename -wire -suffix _flop w:u_dut.copy*_reg %ci1:+$dff[Q] t:$dff %i
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy0_reg_flop -port D -portbit 0 -ctrl flip_c0_b0 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy0_reg_flop -port D -portbit 1 -ctrl flip_c0_b1 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy0_reg_flop -port D -portbit 2 -ctrl flip_c0_b2 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy0_reg_flop -port D -portbit 3 -ctrl flip_c0_b3 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy1_reg_flop -port D -portbit 0 -ctrl flip_c1_b0 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy1_reg_flop -port D -portbit 1 -ctrl flip_c1_b1 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy1_reg_flop -port D -portbit 2 -ctrl flip_c1_b2 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy1_reg_flop -port D -portbit 3 -ctrl flip_c1_b3 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy2_reg_flop -port D -portbit 0 -ctrl flip_c2_b0 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy2_reg_flop -port D -portbit 1 -ctrl flip_c2_b1 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy2_reg_flop -port D -portbit 2 -ctrl flip_c2_b2 1 1
mutate -mode inv -module tmr_upset_harness -cell u_dut.copy2_reg_flop -port D -portbit 3 -ctrl flip_c2_b3 1 1

[files]
rtl/tk_defs.vh
rtl/tk_tmr_reg.v
formal/tmr_upset/tmr_upset_harness.sv
