// Proof harnesses with the bound property checkers, for simulation
+define+TK_PROOF
-Irtl
rtl/tk_sync_2ff.v
rtl/tk_sync_vote.v
rtl/tk_tmr_reg.v
rtl/tk_fifo.v
rtl/tk_secded_enc.v
rtl/tk_secded_dec.v
rtl/tk_trigger.v
rtl/tk_trigger_deadtime.v
rtl/tk_trigger_engines.v
rtl/tk_trigger_neural.v
rtl/tk_fault_watch.v
rtl/tk_counters_count.v
rtl/tk_timetag.v
rtl/tk_counters.v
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
rtl/tk_ram_sp.v
dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.v
formal/common/trigger_harness.sv
formal/watchdog_progress/watchdog_progress_harness.sv
formal/tmr_upset/tmr_upset_harness.sv
formal/live_dead/live_dead_harness.sv
formal/atomic_commit/atomic_commit_harness.sv
dv/checkers/tk_props_chk.sv
formal/sim/props_tb.sv
