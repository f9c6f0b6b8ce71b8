# Health monitor unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

HEALTH_TESTS := health_mon health_mon_random health_rate_reset_ecc health_cond_reset \
	health_rate_unused_ecc health_status_window
TESTS += $(HEALTH_TESTS)

HEALTH_SEED_health_mon := 1
HEALTH_SEED_health_mon_random := 20071
HEALTH_SEED_health_rate_reset_ecc := 1
HEALTH_SEED_health_cond_reset := 1
HEALTH_SEED_health_rate_unused_ecc := 1
HEALTH_SEED_health_status_window := 1

HEALTH_RTL := rtl/tk_health_mon.v rtl/tk_health_ro.v rtl/tk_health_rate.v rtl/tk_health_log.v \
	rtl/tk_tmr_reg.v rtl/tk_log_fifo.v \
	rtl/tk_secded_enc.v rtl/tk_secded_dec.v rtl/tk_ram_1r1w.v \
	dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v
HEALTH_TB := dv/unit/health/tk_health_mon_tb.sv dv/checkers/tk_health_mon_chk.sv \
	dv/checkers/tk_tmr_reg_chk.sv dv/checkers/tk_fifo_chk.sv dv/checkers/tk_log_fifo_chk.sv \
	dv/checkers/tk_ram_1r1w_chk.sv

# Start from random flop and memory contents, so nothing relies on initial values
$(BUILD)/health/tb/Vtb_health: $(HEALTH_RTL) $(HEALTH_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the health monitor testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl \
		--top-module tk_health_mon_tb --Mdir $(@D)/obj -o ../Vtb_health -j $(UNIT_JOBS) $(COV_VFLAGS) \
		$(HEALTH_RTL) $(HEALTH_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL health_mon: build failed"; exit 1)

.PHONY: $(addprefix test-,$(HEALTH_TESTS))
$(addprefix test-,$(HEALTH_TESTS)): test-%: $(BUILD)/health/tb/Vtb_health
	$(call unit_run,$*,$(BUILD)/health/$*/run.log,cd $(BUILD)/health/$* && ../tb/Vtb_health +name=$* \
		+seed=$(HEALTH_SEED_$*) +verilator+rand+reset+2 +verilator+seed+$(HEALTH_SEED_$*) +verilator+quiet $(call cov_file,$*))

# Build the shared simulator once before the parallel runs
PREBUILD += $(BUILD)/health/tb/Vtb_health
