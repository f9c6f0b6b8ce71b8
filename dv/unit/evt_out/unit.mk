# Event output unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

EVT_OUT_TESTS := evt_out evt_out_reset evt_out_stuck evt_out_small evt_out_upset
TESTS += $(EVT_OUT_TESTS)

EVT_OUT_RTL := rtl/tk_evt_out.v rtl/tk_crc32.v rtl/tk_tmr_reg.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v
EVT_OUT_TB := dv/unit/evt_out/tb_evt_out.sv dv/checkers/tk_evt_out_chk.sv
EVT_OUT_DEFINES :=

EVT_OUT_SIM := $(BUILD)/evt_out/tb/Vtb_evt_out
EVT_OUT_SMALL_SIM := $(BUILD)/evt_out/small/Vtb_evt_out

# One simulator for the full-size tests, which pick their sequence by plus-argument,
# and one at two engines and two outputs for the padding test
$(EVT_OUT_SMALL_SIM): EVT_OUT_DEFINES := +define+TB_N_ENG=2 +define+TB_N_OUT=2

$(EVT_OUT_SIM) $(EVT_OUT_SMALL_SIM): $(EVT_OUT_RTL) $(EVT_OUT_TB) rtl/tk_defs.vh rtl/tk_secded_width.vh
	@mkdir -p $(@D)
	@echo "Building the event output testbench in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl $(EVT_OUT_DEFINES) --top-module tb_evt_out --Mdir $(@D) \
		-o Vtb_evt_out -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(EVT_OUT_RTL) $(EVT_OUT_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL evt_out: build"; exit 1)

$(filter-out test-evt_out_small,$(addprefix test-,$(EVT_OUT_TESTS))): test-%: $(EVT_OUT_SIM)
	$(call unit_run,$*,$(BUILD)/evt_out/run/$*.log,$(EVT_OUT_SIM) +test=$* +seed=5 $(call cov_file,$*))

test-evt_out_small: $(EVT_OUT_SMALL_SIM)
	$(call unit_run,evt_out_small,$(BUILD)/evt_out/run/evt_out_small.log,$(EVT_OUT_SMALL_SIM) +test=evt_out_small +seed=5 $(call cov_file,evt_out_small))

.PHONY: $(addprefix test-,$(EVT_OUT_TESTS))

PREBUILD += $(EVT_OUT_SIM) $(EVT_OUT_SMALL_SIM)
