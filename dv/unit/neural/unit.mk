# Neural path unit test

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

NEURAL_TESTS := neural
TESTS += $(NEURAL_TESTS)

NEURAL_RTL := rtl/tk_spike_enc.v rtl/tk_neuron_l1.v rtl/tk_neuron_l2.v rtl/tk_neuron_core.v rtl/tk_neuron_out.v \
	rtl/tk_neuron_bank.v rtl/tk_neuron_update.v rtl/tk_weight_port.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v \
	rtl/tk_tmr_reg.v rtl/tk_ram_sp.v dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.v
NEURAL_TB := dv/unit/neural/tb_neural.sv dv/checkers/tk_spike_enc_chk.sv dv/checkers/tk_neuron_core_chk.sv \
	dv/checkers/tk_neuron_l1_chk.sv dv/checkers/tk_neuron_l2_chk.sv dv/checkers/tk_ram_sp_chk.sv dv/checkers/tk_tmr_reg_chk.sv
NEURAL_RTL_EXTRA ?=
NEURAL_SEED ?= 1

$(BUILD)/neural/neural/Vtb_neural: $(NEURAL_RTL) $(NEURAL_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building neural in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl $(NEURAL_RTL_EXTRA) \
		--top-module tb_neural --Mdir $(@D) -o Vtb_neural -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) \
		$(NEURAL_RTL) $(NEURAL_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL neural: build"; exit 1)

test-neural: $(BUILD)/neural/neural/Vtb_neural
	$(call unit_run,neural,$(BUILD)/neural/neural.run.log,$(BUILD)/neural/neural/Vtb_neural +seed=$(NEURAL_SEED) \
		$(call cov_file,neural))

.PHONY: test-neural
