# Counters and time tag unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

COUNTERS_TESTS := counters counters_upset counters_stuck counters_nominal counters_nominal_start \
	counters_limits_split
TESTS += $(COUNTERS_TESTS)

COUNTERS_RTL := rtl/tk_counters.v rtl/tk_counters_count.v rtl/tk_timetag.v rtl/tk_tmr_reg.v rtl/tk_sync_2ff.v \
	rtl/tk_sync_vote.v
COUNTERS_TB := dv/unit/counters/tb_counters.sv dv/checkers/tk_counters_chk.sv

COUNTERS_SIM := $(BUILD)/counters/tb/Vtb_counters

# One simulator for every test, which picks its sequence by plus-argument
$(COUNTERS_SIM): $(COUNTERS_RTL) $(COUNTERS_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the counters testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_counters --Mdir $(@D) \
		-o Vtb_counters -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(COUNTERS_RTL) $(COUNTERS_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL counters: build"; exit 1)

$(addprefix test-,$(COUNTERS_TESTS)): test-%: $(COUNTERS_SIM)
	$(call unit_run,$*,$(BUILD)/counters/run/$*.log,$(COUNTERS_SIM) +test=$* +seed=3 $(call cov_file,$*))

.PHONY: $(addprefix test-,$(COUNTERS_TESTS))

PREBUILD += $(COUNTERS_SIM)

# Heartbeat triplet upsets against TMR_MISMATCH
COUNTERS_BEAT_TB := dv/unit/counters/tb_counters_beat.sv
COUNTERS_BEAT_SIM := $(BUILD)/counters/beat/Vtb_counters_beat
TESTS += counters_beat_upset

$(COUNTERS_BEAT_SIM): $(COUNTERS_RTL) $(COUNTERS_BEAT_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building counters_beat_upset in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_counters_beat --Mdir $(@D) \
		-o Vtb_counters_beat -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(COUNTERS_RTL) $(COUNTERS_BEAT_TB) \
		> $(@D).build.log 2>&1 || (tail -n 30 $(@D).build.log; echo "FAIL counters_beat_upset: build"; exit 1)

test-counters_beat_upset: $(COUNTERS_BEAT_SIM)
	$(call unit_run,counters_beat_upset,$(BUILD)/counters/counters_beat_upset.run.log,$(COUNTERS_BEAT_SIM) $(call cov_file,counters_beat_upset))

.PHONY: test-counters_beat_upset
