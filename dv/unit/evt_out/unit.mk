# Event output unit tests

BUILD ?= build
VERILATOR ?= verilator

EVT_OUT_TESTS := evt_out evt_out_reset evt_out_stuck evt_out_small evt_out_upset
TESTS += $(EVT_OUT_TESTS)

EVT_OUT_RTL := rtl/tk_evt_out.v rtl/tk_crc32.v rtl/tk_tmr_reg.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v
EVT_OUT_TB := dv/unit/evt_out/tb_evt_out.sv dv/checkers/tk_evt_out_chk.sv
EVT_OUT_DEFINES :=

# Build the padding test at two engines and two outputs
$(BUILD)/evt_out/evt_out_small/Vtb_evt_out: EVT_OUT_DEFINES := +define+TB_N_ENG=2 +define+TB_N_OUT=2

$(BUILD)/evt_out/%/Vtb_evt_out: $(EVT_OUT_RTL) $(EVT_OUT_TB) rtl/tk_defs.vh rtl/tk_secded_width.vh
	@mkdir -p $(@D)
	@echo "Building $* in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Wno-fatal -Irtl $(EVT_OUT_DEFINES) --top-module tb_evt_out --Mdir $(@D) \
		-o Vtb_evt_out -j 2 -CFLAGS -O1 $(COV_VFLAGS) $(EVT_OUT_RTL) $(EVT_OUT_TB) > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL $*: build"; exit 1)

$(addprefix test-,$(EVT_OUT_TESTS)): test-%: $(BUILD)/evt_out/%/Vtb_evt_out
	$(BUILD)/evt_out/$*/Vtb_evt_out +test=$* +seed=5 $(call cov_file,$*)

.PHONY: $(addprefix test-,$(EVT_OUT_TESTS))
