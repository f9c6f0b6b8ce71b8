# Input conditioner unit test

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

TESTS += input_cond

INPUT_COND_RTL := rtl/tk_input_cond.v rtl/tk_ro_filter.v rtl/tk_ab_merge.v rtl/tk_sync_2ff.v rtl/tk_tmr_reg.v
INPUT_COND_TB := dv/unit/input_cond/tb_input_cond.sv dv/checkers/tk_input_cond_chk.sv dv/checkers/tk_sync_2ff_chk.sv
INPUT_COND_SEED ?= 1

$(BUILD)/input_cond/input_cond/Vtb_input_cond: $(INPUT_COND_RTL) $(INPUT_COND_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building input_cond in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Irtl --top-module tb_input_cond -Mdir $(@D)/obj \
		-o ../Vtb_input_cond -j $(UNIT_JOBS) $(COV_VFLAGS) $(INPUT_COND_RTL) $(INPUT_COND_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL input_cond: build failed"; exit 1)

.PHONY: test-input_cond
test-input_cond: $(BUILD)/input_cond/input_cond/Vtb_input_cond
	$(call unit_run,input_cond,$(BUILD)/input_cond/input_cond/run.log,cd $(BUILD)/input_cond/input_cond && ./Vtb_input_cond +seed=$(INPUT_COND_SEED) \
		+verilator+quiet $(call cov_file,input_cond))

# Widths raised and lowered on lines held high
TESTS += input_cond_width

# Build the shared simulator once before the parallel runs
PREBUILD += $(BUILD)/input_cond/input_cond/Vtb_input_cond

.PHONY: test-input_cond_width
test-input_cond_width: $(BUILD)/input_cond/input_cond/Vtb_input_cond
	$(call unit_run,input_cond_width,$(BUILD)/input_cond/input_cond/width.log,cd $(BUILD)/input_cond/input_cond && \
		./Vtb_input_cond +test=input_cond_width +seed=$(INPUT_COND_SEED) +verilator+quiet $(call cov_file,input_cond_width))
