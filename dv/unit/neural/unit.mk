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

# Pending count upsets of the spike encoder, against the bound of the upset table
SPIKE_PEND_TESTS := spike_pend_upset
TESTS += $(SPIKE_PEND_TESTS)

SPIKE_PEND_RTL := rtl/tk_spike_enc.v rtl/tk_tmr_reg.v
SPIKE_PEND_TB := dv/unit/neural/tb_spike_pend.sv

$(BUILD)/neural/spike_pend/Vtb_spike_pend: $(SPIKE_PEND_RTL) $(SPIKE_PEND_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building spike_pend_upset in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_spike_pend --Mdir $(@D) \
		-o Vtb_spike_pend -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(SPIKE_PEND_RTL) $(SPIKE_PEND_TB) \
		> $(@D).build.log 2>&1 || (tail -n 30 $(@D).build.log; echo "FAIL spike_pend_upset: build"; exit 1)

test-spike_pend_upset: $(BUILD)/neural/spike_pend/Vtb_spike_pend
	$(call unit_run,spike_pend_upset,$(BUILD)/neural/spike_pend_upset.run.log,$(BUILD)/neural/spike_pend/Vtb_spike_pend $(call cov_file,spike_pend_upset))

.PHONY: test-spike_pend_upset

# Upsets of the layer-2 pair register, against the bound of the upset table
OUT_PAIR_TESTS := neuron_out_pair_upset
TESTS += $(OUT_PAIR_TESTS)

OUT_PAIR_RTL := rtl/tk_neuron_out.v rtl/tk_neuron_bank.v rtl/tk_neuron_update.v rtl/tk_secded_enc.v \
	rtl/tk_secded_dec.v rtl/tk_tmr_reg.v rtl/tk_ram_sp.v dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.v
OUT_PAIR_TB := dv/unit/neural/tb_neuron_out_pair.sv

$(BUILD)/neural/out_pair/Vtb_neuron_out_pair: $(OUT_PAIR_RTL) $(OUT_PAIR_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building neuron_out_pair_upset in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_neuron_out_pair \
		--Mdir $(@D) -o Vtb_neuron_out_pair -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(OUT_PAIR_RTL) \
		$(OUT_PAIR_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL neuron_out_pair_upset: build"; exit 1)

test-neuron_out_pair_upset: $(BUILD)/neural/out_pair/Vtb_neuron_out_pair
	$(call unit_run,neuron_out_pair_upset,$(BUILD)/neural/neuron_out_pair_upset.run.log,$(BUILD)/neural/out_pair/Vtb_neuron_out_pair $(call cov_file,neuron_out_pair_upset))

.PHONY: test-neuron_out_pair_upset

# Correction counts of the layer-2 weight scrub when the write-back meets a host write or a local reset
OUT_SCRUB_TESTS := neuron_out_scrub_count
TESTS += $(OUT_SCRUB_TESTS)

OUT_SCRUB_TB := dv/unit/neural/tb_neuron_out_scrub.sv

$(BUILD)/neural/out_scrub/Vtb_neuron_out_scrub: $(OUT_PAIR_RTL) $(OUT_SCRUB_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building neuron_out_scrub_count in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_neuron_out_scrub \
		--Mdir $(@D) -o Vtb_neuron_out_scrub -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(OUT_PAIR_RTL) \
		$(OUT_SCRUB_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL neuron_out_scrub_count: build"; exit 1)

test-neuron_out_scrub_count: $(BUILD)/neural/out_scrub/Vtb_neuron_out_scrub
	$(call unit_run,neuron_out_scrub_count,$(BUILD)/neural/neuron_out_scrub_count.run.log,$(BUILD)/neural/out_scrub/Vtb_neuron_out_scrub $(call cov_file,neuron_out_scrub_count))

.PHONY: test-neuron_out_scrub_count

# Mismatch output of an output neuron for upsets of its weight memory and membrane in one cycle and
# in adjacent cycles
OUT_MISMATCH_TESTS := neuron_out_mismatch
TESTS += $(OUT_MISMATCH_TESTS)

OUT_MISMATCH_TB := dv/unit/neural/tb_neuron_out_mismatch.sv

$(BUILD)/neural/out_mismatch/Vtb_neuron_out_mismatch: $(OUT_PAIR_RTL) $(OUT_MISMATCH_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building neuron_out_mismatch in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl --top-module tb_neuron_out_mismatch \
		--Mdir $(@D) -o Vtb_neuron_out_mismatch -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(OUT_PAIR_RTL) \
		$(OUT_MISMATCH_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL neuron_out_mismatch: build"; exit 1)

test-neuron_out_mismatch: $(BUILD)/neural/out_mismatch/Vtb_neuron_out_mismatch
	$(call unit_run,neuron_out_mismatch,$(BUILD)/neural/neuron_out_mismatch.run.log,$(BUILD)/neural/out_mismatch/Vtb_neuron_out_mismatch $(call cov_file,neuron_out_mismatch))

.PHONY: test-neuron_out_mismatch
