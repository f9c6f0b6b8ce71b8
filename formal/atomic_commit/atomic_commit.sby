[options]
mode prove
depth 8

[engines]
smtbmc yices

[script]
read_slang -DTK_PROOF -I. tk_cfg.v tk_cfg_active.v tk_cfg_apb.v tk_cfg_check.v tk_cfg_commit.v tk_cfg_crc.v tk_cfg_defaults.v tk_cfg_regs.v tk_cfg_scrub.v tk_cfg_shadow.v tk_cfg_sweep.v tk_crc32.v tk_secded_enc.v tk_secded_dec.v tk_ram_sp.v tk_tmr_reg.v atomic_commit_sram.sv atomic_commit_harness.sv --top atomic_commit_harness
prep -top atomic_commit_harness
setundef -undriven -anyseq

[files]
rtl/tk_defs.vh
rtl/tk_cfg_map.vh
rtl/tk_secded_width.vh
rtl/tk_cfg.v
rtl/tk_cfg_active.v
rtl/tk_cfg_apb.v
rtl/tk_cfg_check.v
rtl/tk_cfg_commit.v
rtl/tk_cfg_crc.v
rtl/tk_cfg_defaults.v
rtl/tk_cfg_regs.v
rtl/tk_cfg_scrub.v
rtl/tk_cfg_shadow.v
rtl/tk_cfg_sweep.v
rtl/tk_crc32.v
rtl/tk_secded_enc.v
rtl/tk_secded_dec.v
rtl/tk_ram_sp.v
rtl/tk_tmr_reg.v
formal/atomic_commit/atomic_commit_sram.sv
formal/atomic_commit/atomic_commit_harness.sv
