# Coincidence unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

TESTS += coinc_directed coinc_random coinc_upset coinc_delay_change

COINC_DIR := dv/unit/coinc
COINC_RTL := rtl/tk_coinc.v rtl/tk_coinc_cond.v rtl/tk_trig_window.v rtl/tk_tile_delay.v \
	rtl/tk_tower_delay.v rtl/tk_stretch.v rtl/tk_tmr_reg.v
COINC_CHK := dv/checkers/tk_coinc_chk.sv dv/checkers/tk_tower_delay_chk.sv dv/checkers/tk_stretch_chk.sv
COINC_TB := $(COINC_DIR)/tb_coinc.sv
COINC_TB_INC := $(COINC_DIR)/tb_coinc_directed.svh $(COINC_DIR)/tb_coinc_random.svh \
	$(COINC_DIR)/tb_coinc_upset.svh $(COINC_DIR)/tb_coinc_delay.svh
COINC_SEED ?= 1

COINC_SIM := $(BUILD)/coinc/tb/Vtb_coinc

# One simulator for every test, which picks its sequence by plus-argument
$(COINC_SIM): $(COINC_RTL) $(COINC_CHK) $(COINC_TB) $(COINC_TB_INC)
	@mkdir -p $(@D)
	@echo "Building the coincidence testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wno-fatal -Wno-lint -Wno-style -Irtl -I$(COINC_DIR) \
		--top-module tb_coinc -j $(UNIT_JOBS) $(COV_VFLAGS) -Mdir $(@D)/obj -o ../Vtb_coinc \
		$(COINC_RTL) $(COINC_CHK) $(COINC_TB) > $(@D)/build.log 2>&1 || \
		(tail -n 20 $(@D)/build.log; echo "FAIL coinc: build failed"; exit 1)

PREBUILD += $(COINC_SIM)

.PHONY: test-coinc_directed test-coinc_random test-coinc_upset test-coinc_delay_change

test-coinc_directed test-coinc_random test-coinc_upset test-coinc_delay_change: test-%: $(COINC_SIM)
	$(call unit_run,$*,$(BUILD)/coinc/$*/run.log,cd $(BUILD)/coinc/$* && ../tb/Vtb_coinc +verilator+quiet +test=$* +seed=$(COINC_SEED) $(call cov_file,$*))
