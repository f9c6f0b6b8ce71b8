# Watchdog and fault manager unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

FAULT_TESTS := fault_mgr fault_mgr_random fault_wd_change
TESTS += $(FAULT_TESTS) upset_count

FAULT_SEED_fault_mgr := 1
FAULT_SEED_fault_mgr_random := 20071
FAULT_SEED_fault_wd_change := 3

FAULT_RTL := rtl/tk_fault_mgr.v rtl/tk_fault_watch.v rtl/tk_tmr_reg.v rtl/tk_log_fifo.v \
	rtl/tk_secded_enc.v rtl/tk_secded_dec.v
FAULT_TB := dv/unit/fault/tk_fault_mgr_tb.sv dv/checkers/tk_fault_mgr_chk.sv \
	dv/checkers/tk_tmr_reg_chk.sv dv/checkers/tk_fifo_chk.sv dv/checkers/tk_log_fifo_chk.sv \
	dv/checkers/tk_fault_watch_chk.sv

# Start from random flop and memory contents, so nothing relies on initial values
$(BUILD)/fault/tb/Vtb_fault: $(FAULT_RTL) $(FAULT_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the fault manager testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl \
		--top-module tk_fault_mgr_tb --Mdir $(@D)/obj -o ../Vtb_fault -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) \
		$(FAULT_RTL) $(FAULT_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL fault_mgr: build failed"; exit 1)

.PHONY: $(addprefix test-,$(FAULT_TESTS))
$(addprefix test-,$(FAULT_TESTS)): test-%: $(BUILD)/fault/tb/Vtb_fault
	$(call unit_run,$*,$(BUILD)/fault/$*/run.log,cd $(BUILD)/fault/$* && ../tb/Vtb_fault +name=$* \
		+seed=$(FAULT_SEED_$*) +verilator+rand+reset+2 +verilator+seed+$(FAULT_SEED_$*) +verilator+quiet $(call cov_file,$*))

# Build the shared simulator once before the parallel runs
PREBUILD += $(BUILD)/fault/tb/Vtb_fault

# Upset counts by group, with flips into their own triplets
UPSET_COUNT_RTL := rtl/tk_upset_count.v rtl/tk_counters_count.v rtl/tk_tmr_reg.v
UPSET_COUNT_TB := dv/unit/fault/tk_upset_count_tb.sv dv/checkers/tk_tmr_reg_chk.sv

$(BUILD)/fault/upset_tb/Vtb_upset_count: $(UPSET_COUNT_RTL) $(UPSET_COUNT_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the upset count testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl \
		--top-module tk_upset_count_tb --Mdir $(@D)/obj -o ../Vtb_upset_count -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) \
		$(UPSET_COUNT_RTL) $(UPSET_COUNT_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL upset_count: build failed"; exit 1)

.PHONY: test-upset_count
test-upset_count: $(BUILD)/fault/upset_tb/Vtb_upset_count
	$(call unit_run,upset_count,$(BUILD)/fault/upset_count/run.log,cd $(BUILD)/fault/upset_count && \
		../upset_tb/Vtb_upset_count +name=upset_count +seed=5 +verilator+rand+reset+2 +verilator+seed+5 \
		+verilator+quiet $(call cov_file,upset_count))

PREBUILD += $(BUILD)/fault/upset_tb/Vtb_upset_count

# Corrected memory error counts, with flips into their own triplets
ECC_COUNT_RTL := rtl/tk_ecc_count.v rtl/tk_counters_count.v rtl/tk_tmr_reg.v
ECC_COUNT_TB := dv/unit/fault/tk_ecc_count_tb.sv dv/checkers/tk_tmr_reg_chk.sv
TESTS += ecc_count

$(BUILD)/fault/ecc_tb/Vtb_ecc_count: $(ECC_COUNT_RTL) $(ECC_COUNT_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the corrected error count testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal --x-assign unique --x-initial unique --timescale 1ns/1ps -Irtl \
		--top-module tk_ecc_count_tb --Mdir $(@D)/obj -o ../Vtb_ecc_count -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) \
		$(ECC_COUNT_RTL) $(ECC_COUNT_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL ecc_count: build failed"; exit 1)

.PHONY: test-ecc_count
test-ecc_count: $(BUILD)/fault/ecc_tb/Vtb_ecc_count
	$(call unit_run,ecc_count,$(BUILD)/fault/ecc_count/run.log,cd $(BUILD)/fault/ecc_count && ../ecc_tb/Vtb_ecc_count +name=ecc_count \
		+seed=7 +verilator+rand+reset+2 +verilator+seed+7 +verilator+quiet $(call cov_file,ecc_count))

PREBUILD += $(BUILD)/fault/ecc_tb/Vtb_ecc_count
