# Layer-1 core unit test

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

NEURON_CORE_TESTS := neuron_core
TESTS += $(NEURON_CORE_TESTS)

NEURON_CORE_RTL := rtl/tk_neuron_core.v rtl/tk_neuron_bank.v rtl/tk_neuron_update.v rtl/tk_secded_enc.v rtl/tk_tmr_reg.v \
	rtl/tk_secded_dec.v rtl/tk_ram_sp.v dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.v
NEURON_CORE_TB := dv/unit/neuron_core/tb_neuron_core.sv dv/checkers/tk_neuron_core_chk.sv dv/checkers/tk_ram_sp_chk.sv
NEURON_CORE_RTL_EXTRA ?=
NEURON_CORE_SEED ?= 1

$(BUILD)/neural/neuron_core/Vtb_neuron_core: $(NEURON_CORE_RTL) $(NEURON_CORE_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building neuron_core in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl $(NEURON_CORE_RTL_EXTRA) \
		--top-module tb_neuron_core --Mdir $(@D) -o Vtb_neuron_core -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) \
		$(NEURON_CORE_RTL) $(NEURON_CORE_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL neuron_core: build"; exit 1)

test-neuron_core: $(BUILD)/neural/neuron_core/Vtb_neuron_core
	$(call unit_run,neuron_core,$(BUILD)/neural/neuron_core.run.log,$(BUILD)/neural/neuron_core/Vtb_neuron_core \
		+seed=$(NEURON_CORE_SEED) $(call cov_file,neuron_core))

.PHONY: test-neuron_core
