// Shipped build of tk_top
+incdir+rtl
rtl/tk_ab_merge.v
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
rtl/tk_coinc.v
rtl/tk_coinc_cond.v
rtl/tk_counters.v
rtl/tk_counters_count.v
rtl/tk_crc32.v
rtl/tk_crc8.v
rtl/tk_ecc_count.v
rtl/tk_evt_out.v
rtl/tk_fault_mgr.v
rtl/tk_fault_watch.v
rtl/tk_fifo.v
rtl/tk_health_mon.v
rtl/tk_health_ro.v
rtl/tk_health_rate.v
rtl/tk_health_log.v
rtl/tk_input_cond.v
rtl/tk_link_rx.v
rtl/tk_log_fifo.v
rtl/tk_neuron_bank.v
rtl/tk_neuron_core.v
rtl/tk_neuron_l1.v
rtl/tk_neuron_l2.v
rtl/tk_neuron_out.v
rtl/tk_neuron_update.v
rtl/tk_ram_1r1w.v
rtl/tk_ram_sp.v
rtl/tk_reset_sync.v
rtl/tk_ro_filter.v
rtl/tk_secded_dec.v
rtl/tk_secded_enc.v
rtl/tk_spike_enc.v
rtl/tk_stretch.v
rtl/tk_sync_2ff.v
rtl/tk_sync_vote.v
rtl/tk_tile_delay.v
rtl/tk_timetag.v
rtl/tk_tmr_reg.v
rtl/tk_tower_delay.v
rtl/tk_trig_window.v
rtl/tk_trigger.v
rtl/tk_trigger_deadtime.v
rtl/tk_trigger_engines.v
rtl/tk_upset_count.v
rtl/tk_trigger_neural.v
rtl/tk_weight_port.v
rtl/tk_top.v
