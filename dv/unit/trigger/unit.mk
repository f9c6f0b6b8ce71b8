# Trigger unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

TRIGGER_TESTS := trigger_latency trigger_upset trigger_random trigger_flight_ecc trigger_stuck \
	trigger_local_reset trigger_stage_upset
TESTS += $(TRIGGER_TESTS)

TRIGGER_RTL := rtl/tk_trigger.v rtl/tk_trigger_neural.v rtl/tk_trigger_deadtime.v rtl/tk_trigger_engines.v \
	rtl/tk_fifo.v rtl/tk_tmr_reg.v rtl/tk_sync_2ff.v rtl/tk_sync_vote.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v
TRIGGER_TB := dv/unit/trigger/tb_trigger.sv dv/checkers/tk_trigger_chk.sv
TRIGGER_RTL_EXTRA ?=
TRIGGER_FIFO_PATHS ?= +define+TB_FLIGHT_MEM=dut.u_flight.mem \
	+define+TB_FLIGHT_RD_COPY=dut.u_flight.g_tmr.u_rd_ptr.copy0_reg \
	+define+TB_FLIGHT_LEVEL_COPY=dut.u_flight.g_tmr.u_level.copy0_reg
TRIGGER_SIM := $(BUILD)/trigger/tb/Vtb_trigger

# One simulator for every test, which picks its sequence by plus-argument
$(TRIGGER_SIM): $(TRIGGER_RTL) $(TRIGGER_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building the trigger testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl $(TRIGGER_RTL_EXTRA) $(TRIGGER_FIFO_PATHS) \
		--top-module tb_trigger --Mdir $(@D) -o Vtb_trigger -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(TRIGGER_RTL) $(TRIGGER_TB) > $(@D).build.log 2>&1 \
		|| (mkdir -p $(@D); tail -n 30 $(@D).build.log; echo "FAIL trigger: build"; exit 1)

$(addprefix test-,$(TRIGGER_TESTS)): test-%: $(TRIGGER_SIM)
	$(call unit_run,$*,$(BUILD)/trigger/run/$*.log,$(TRIGGER_SIM) +test=$* +seed=1 $(call cov_file,$*))

.PHONY: $(addprefix test-,$(TRIGGER_TESTS))

PREBUILD += $(TRIGGER_SIM)
