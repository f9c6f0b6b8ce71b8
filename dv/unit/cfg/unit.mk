# Configuration unit tests

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

CFG_TESTS := cfg_regs cfg_errors cfg_commit cfg_refuse cfg_safe cfg_reset cfg_upset cfg_random \
	cfg_scrub cfg_scrub_meet cfg_flop_upset cfg_refuse_timing cfg_apb_upset cfg_copy_upset \
	cfg_check_upset cfg_read_upset cfg_reset_transfer
CFG_FAULT_TESTS := cfg_crc_fault cfg_stuck
TESTS += $(CFG_TESTS) $(CFG_FAULT_TESTS)

CFG_RTL := rtl/tk_cfg.v rtl/tk_cfg_apb.v rtl/tk_cfg_regs.v rtl/tk_cfg_commit.v rtl/tk_cfg_active.v \
	rtl/tk_cfg_check.v rtl/tk_cfg_crc.v rtl/tk_cfg_defaults.v rtl/tk_cfg_scrub.v rtl/tk_cfg_shadow.v rtl/tk_cfg_sweep.v \
	rtl/tk_tmr_reg.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v rtl/tk_ram_sp.v \
	dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.v
CFG_DEPS := $(CFG_RTL) rtl/tk_defs.vh rtl/tk_cfg_map.vh rtl/tk_secded_width.vh \
	dv/unit/cfg/tb_cfg.sv dv/unit/cfg/tb_cfg_model.svh dv/unit/cfg/tb_cfg_tests.svh \
	dv/unit/cfg/tb_cfg_scrub_tests.svh dv/unit/cfg/tb_cfg_harden_tests.svh dv/unit/cfg/tb_cfg_check_tests.svh \
	dv/unit/cfg/tb_cfg_transfer_tests.svh \
	dv/tb/tb_stuck_cfg.svh \
	dv/checkers/tk_cfg_chk.sv
# Compile without optimization. The test sequence becomes one coroutine of
# about 200,000 lines of C++, which gcc takes over 20 minutes to optimize and
# under 4 minutes to compile at -O0.
CFG_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Irtl -Idv/unit/cfg -Idv/tb --top-module tb_cfg \
	-o Vtb_cfg -j $(UNIT_JOBS) -MAKEFLAGS OPT_FAST=-O0 -MAKEFLAGS OPT_SLOW=-O0 $(COV_VFLAGS)
CFG_CHECKERS := dv/checkers/tk_cfg_chk.sv dv/checkers/tk_ram_sp_chk.sv

# Every checker, the triplet checker included
$(BUILD)/cfg/all/Vtb_cfg: $(CFG_DEPS) dv/checkers/tk_tmr_reg_chk.sv dv/checkers/tk_ram_sp_chk.sv
	@mkdir -p $(@D)
	@echo "Building the configuration testbench in $(@D)"
	$(VERILATOR) $(CFG_VFLAGS) --Mdir $(@D) $(CFG_RTL) $(CFG_CHECKERS) dv/checkers/tk_tmr_reg_chk.sv \
		dv/unit/cfg/tb_cfg.sv > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL cfg: build"; exit 1)

# The CRC fault test splits a triplet on purpose, and the stuck test loads all three copies
# of one behind its logic, both of which the triplet checker refuses
$(BUILD)/cfg/split/Vtb_cfg: $(CFG_DEPS) dv/checkers/tk_ram_sp_chk.sv
	@mkdir -p $(@D)
	@echo "Building the configuration testbench without the triplet checker in $(@D)"
	$(VERILATOR) $(CFG_VFLAGS) --Mdir $(@D) $(CFG_RTL) $(CFG_CHECKERS) \
		dv/unit/cfg/tb_cfg.sv > $(@D).build.log 2>&1 \
		|| (tail -n 30 $(@D).build.log; echo "FAIL cfg: build"; exit 1)

$(addprefix test-,$(CFG_TESTS)): test-%: $(BUILD)/cfg/all/Vtb_cfg
	$(call unit_run,$*,$(BUILD)/cfg/run/$*.log,$(BUILD)/cfg/all/Vtb_cfg +test=$* +seed=1 $(call cov_file,$*))

$(addprefix test-,$(CFG_FAULT_TESTS)): test-%: $(BUILD)/cfg/split/Vtb_cfg
	$(call unit_run,$*,$(BUILD)/cfg/run/$*.log,$(BUILD)/cfg/split/Vtb_cfg +test=$* +seed=1 $(call cov_file,$*))

.PHONY: $(addprefix test-,$(CFG_TESTS) $(CFG_FAULT_TESTS))

# Build the shared simulators once before the parallel runs
PREBUILD += $(BUILD)/cfg/all/Vtb_cfg $(BUILD)/cfg/split/Vtb_cfg
