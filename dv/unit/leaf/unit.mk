# Leaf library unit tests

BUILD ?= build
VERILATOR ?= verilator
IVERILOG ?= iverilog
PYTHON ?= python3

include dv/unit/run.mk

# Take the synthesis command from the team's tool include when this file runs alone
ifndef synth_json
-include $(CURDIR)/tools/tools.mk
endif

LEAF_DIR := dv/unit/leaf
LEAF_OUT = $(BUILD)/leaf/$(LEAF_NAME)

# Make elaboration errors fatal, since -Wno-fatal would let a refused shape through
LEAF_VFLAGS := --binary --timing --assert -Wall -Wno-fatal -Werror-USERERROR -Werror-USERFATAL \
	--timescale 1ns/1ps -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) -I$(CURDIR)/rtl -I$(CURDIR)/$(LEAF_DIR)
LEAF_IVFLAGS := -g2012 -I$(CURDIR)/rtl -I$(CURDIR)/$(LEAF_DIR)

LEAF_MODELS_1P := dv/models/RM_IHPSG13_1P_64x64_c2_bm_bist.v dv/models/RM_IHPSG13_1P_512x64_c2_bm_bist.v
LEAF_MODELS_2P := dv/models/RM_IHPSG13_2P_256x32_c2_bm_bist.v

LEAF_SYNC_FILES := rtl/tk_sync_2ff.v rtl/tk_reset_sync.v $(LEAF_DIR)/tk_sync_tb.sv
LEAF_SYNC_CHECKERS := dv/checkers/tk_sync_2ff_chk.sv
LEAF_VOTE_FILES := rtl/tk_sync_2ff.v rtl/tk_sync_vote.v $(LEAF_DIR)/tk_sync_vote_tb.sv
LEAF_VOTE_CHECKERS := dv/checkers/tk_sync_vote_chk.sv
LEAF_TMR_FILES := rtl/tk_tmr_reg.v $(LEAF_DIR)/tk_tmr_reg_lane.sv $(LEAF_DIR)/tk_tmr_reg_tb.sv
LEAF_TMR_CHECKERS := dv/checkers/tk_tmr_reg_chk.sv
LEAF_SECDED_FILES := rtl/tk_secded_enc.v rtl/tk_secded_dec.v $(LEAF_DIR)/tk_secded_lane.sv \
	$(LEAF_DIR)/tk_secded_tb.sv
LEAF_FIFO_FILES := rtl/tk_fifo.v rtl/tk_tmr_reg.v $(LEAF_DIR)/tk_fifo_lane.sv $(LEAF_DIR)/tk_fifo_tb.sv
LEAF_FIFO_CHECKERS := dv/checkers/tk_fifo_chk.sv dv/checkers/tk_tmr_reg_chk.sv
LEAF_LOG_FILES := rtl/tk_log_fifo.v rtl/tk_tmr_reg.v rtl/tk_secded_enc.v rtl/tk_secded_dec.v \
	$(LEAF_DIR)/tk_log_fifo_lane.sv $(LEAF_DIR)/tk_log_fifo_tb.sv
LEAF_LOG_CHECKERS := dv/checkers/tk_log_fifo_chk.sv dv/checkers/tk_fifo_chk.sv dv/checkers/tk_tmr_reg_chk.sv
LEAF_RAM_SP_FILES := rtl/tk_ram_sp.v $(LEAF_MODELS_1P) $(LEAF_DIR)/tk_ram_sp_lane.sv \
	$(LEAF_DIR)/tk_ram_sp_tb.sv
LEAF_RAM_SP_CHECKERS := dv/checkers/tk_ram_sp_chk.sv
LEAF_RAM_1R1W_FILES := rtl/tk_ram_1r1w.v rtl/tk_tmr_reg.v $(LEAF_MODELS_2P) $(LEAF_DIR)/tk_ram_1r1w_lane.sv \
	$(LEAF_DIR)/tk_ram_1r1w_tb.sv
LEAF_RAM_1R1W_CHECKERS := dv/checkers/tk_ram_1r1w_chk.sv

# Last commit with the original SEC-DED mask functions, kept as the reference
LEAF_SECDED_REF := ac3d9c02604c2bc0dc669ac7a59ffaa16dd73bfc

LEAF_VERILATOR_TESTS := leaf_sync leaf_sync_vote leaf_tmr leaf_secded leaf_fifo leaf_log_fifo leaf_ram_sp \
	leaf_ram_1r1w
LEAF_ICARUS_TESTS := leaf_sync_iv leaf_sync_vote_iv leaf_tmr_iv leaf_secded_iv leaf_fifo_iv leaf_ram_sp_iv leaf_ram_1r1w_iv
LEAF_TESTS := $(LEAF_VERILATOR_TESTS) $(LEAF_ICARUS_TESTS) leaf_fifo_chk leaf_tmr_keep leaf_secded_masks

TESTS += $(LEAF_TESTS)

.PHONY: $(addprefix test-,$(LEAF_TESTS))

# Run the simulation and judge it as every unit test is judged
define leaf_simulate
$(call unit_run,$(LEAF_NAME),$(LEAF_OUT)/sim.log,$(LEAF_RUN))
endef

define leaf_verilate
@mkdir -p $(LEAF_OUT)
@echo "$(LEAF_NAME): building $(LEAF_TOP) with Verilator"
@$(VERILATOR) $(LEAF_VFLAGS) $(LEAF_DEFINES) --Mdir $(LEAF_OUT) --top-module $(LEAF_TOP) $(LEAF_FILES) \
	> $(LEAF_OUT)/build.log 2>&1 || \
	{ tail -n 30 $(LEAF_OUT)/build.log; echo "FAIL $(LEAF_NAME): Verilator build failed"; exit 1; }
endef

define leaf_icarus
@mkdir -p $(LEAF_OUT)
@echo "$(LEAF_NAME): building $(LEAF_TOP) with Icarus"
@$(IVERILOG) $(LEAF_IVFLAGS) $(LEAF_DEFINES) -o $(LEAF_OUT)/sim.vvp -s $(LEAF_TOP) $(LEAF_FILES) \
	> $(LEAF_OUT)/build.log 2>&1 || \
	{ tail -n 30 $(LEAF_OUT)/build.log; echo "FAIL $(LEAF_NAME): Icarus build failed"; exit 1; }
endef

# Verilator runs, with the bound checkers
$(addprefix test-,$(LEAF_VERILATOR_TESTS)): LEAF_RUN = $(LEAF_OUT)/V$(LEAF_TOP) +name=$(LEAF_NAME) $(call cov_file,$(LEAF_NAME))
$(addprefix test-,$(LEAF_VERILATOR_TESTS)):
	$(leaf_verilate)
	$(leaf_simulate)

# Icarus runs, without checkers, since Icarus takes neither bind nor concurrent assertions
$(addprefix test-,$(LEAF_ICARUS_TESTS)): LEAF_RUN = vvp -n $(LEAF_OUT)/sim.vvp +name=$(LEAF_NAME)
$(addprefix test-,$(LEAF_ICARUS_TESTS)):
	$(leaf_icarus)
	$(leaf_simulate)

test-leaf_sync test-leaf_sync_iv: LEAF_TOP = tk_sync_tb
test-leaf_sync: LEAF_NAME = leaf_sync
test-leaf_sync: LEAF_FILES = $(LEAF_SYNC_FILES) $(LEAF_SYNC_CHECKERS)
test-leaf_sync_iv: LEAF_NAME = leaf_sync_iv
test-leaf_sync_iv: LEAF_FILES = $(LEAF_SYNC_FILES)

# The copies' own checkers stay out, because the flips break each copy's latency on purpose
test-leaf_sync_vote test-leaf_sync_vote_iv: LEAF_TOP = tk_sync_vote_tb
test-leaf_sync_vote: LEAF_NAME = leaf_sync_vote
test-leaf_sync_vote: LEAF_FILES = $(LEAF_VOTE_FILES) $(LEAF_VOTE_CHECKERS)
test-leaf_sync_vote_iv: LEAF_NAME = leaf_sync_vote_iv
test-leaf_sync_vote_iv: LEAF_FILES = $(LEAF_VOTE_FILES)

test-leaf_tmr test-leaf_tmr_iv: LEAF_TOP = tk_tmr_reg_tb
test-leaf_tmr: LEAF_NAME = leaf_tmr
test-leaf_tmr: LEAF_FILES = $(LEAF_TMR_FILES) $(LEAF_TMR_CHECKERS)
test-leaf_tmr_iv: LEAF_NAME = leaf_tmr_iv
test-leaf_tmr_iv: LEAF_FILES = $(LEAF_TMR_FILES)

test-leaf_secded test-leaf_secded_iv: LEAF_TOP = tk_secded_tb
test-leaf_secded: LEAF_NAME = leaf_secded
test-leaf_secded: LEAF_FILES = $(LEAF_SECDED_FILES)
test-leaf_secded_iv: LEAF_NAME = leaf_secded_iv
test-leaf_secded_iv: LEAF_FILES = $(LEAF_SECDED_FILES)
test-leaf_secded_iv: LEAF_DEFINES = -DTB_LIGHT

test-leaf_fifo test-leaf_fifo_iv: LEAF_TOP = tk_fifo_tb
test-leaf_fifo: LEAF_NAME = leaf_fifo
test-leaf_fifo: LEAF_FILES = $(LEAF_FIFO_FILES) $(LEAF_FIFO_CHECKERS)
test-leaf_fifo_iv: LEAF_NAME = leaf_fifo_iv
test-leaf_fifo_iv: LEAF_FILES = $(LEAF_FIFO_FILES)
test-leaf_fifo_iv: LEAF_DEFINES = -DTB_ILLEGAL

test-leaf_log_fifo: LEAF_TOP = tk_log_fifo_tb
test-leaf_log_fifo: LEAF_NAME = leaf_log_fifo
test-leaf_log_fifo: LEAF_FILES = $(LEAF_LOG_FILES) $(LEAF_LOG_CHECKERS)

test-leaf_ram_sp test-leaf_ram_sp_iv: LEAF_TOP = tk_ram_sp_tb
test-leaf_ram_sp: LEAF_NAME = leaf_ram_sp
test-leaf_ram_sp: LEAF_FILES = $(LEAF_RAM_SP_FILES) $(LEAF_RAM_SP_CHECKERS)
test-leaf_ram_sp_iv: LEAF_NAME = leaf_ram_sp_iv
test-leaf_ram_sp_iv: LEAF_FILES = $(LEAF_RAM_SP_FILES)

test-leaf_ram_1r1w test-leaf_ram_1r1w_iv: LEAF_TOP = tk_ram_1r1w_tb
test-leaf_ram_1r1w: LEAF_NAME = leaf_ram_1r1w
test-leaf_ram_1r1w: LEAF_FILES = $(LEAF_RAM_1R1W_FILES) $(LEAF_RAM_1R1W_CHECKERS)
test-leaf_ram_1r1w_iv: LEAF_NAME = leaf_ram_1r1w_iv
test-leaf_ram_1r1w_iv: LEAF_FILES = $(LEAF_RAM_1R1W_FILES)

# Drive illegal pushes and pops into the bound FIFO checker, which must stop the run
test-leaf_fifo_chk: LEAF_NAME = leaf_fifo_chk
test-leaf_fifo_chk: LEAF_TOP = tk_fifo_tb
test-leaf_fifo_chk: LEAF_FILES = $(LEAF_FIFO_FILES) $(LEAF_FIFO_CHECKERS)
test-leaf_fifo_chk: LEAF_DEFINES = +define+TB_ILLEGAL
test-leaf_fifo_chk:
	$(leaf_verilate)
	@echo "leaf_fifo_chk: running with a push while full, which the checker must refuse"
	@$(LEAF_OUT)/V$(LEAF_TOP) +name=$(LEAF_NAME) $(call cov_file,$(LEAF_NAME)) > $(LEAF_OUT)/sim.log 2>&1; \
	rc=$$?; grep -v -E '^(PASS|FAIL) $(LEAF_NAME)(:|$$)' $(LEAF_OUT)/sim.log; \
	if [ "$$rc" != 0 ] && grep -q 'Assertion failed in .*a_no_overflow' $(LEAF_OUT)/sim.log; then \
		echo "PASS $(LEAF_NAME)"; \
	else \
		echo "FAIL $(LEAF_NAME): the checker let a push while full pass (exit $$rc)"; exit 1; \
	fi

# Synthesize the triplicated register alone and inside a FIFO, and count its copies
test-leaf_tmr_keep: LEAF_NAME = leaf_tmr_keep
test-leaf_tmr_keep:
	@mkdir -p $(LEAF_OUT)
	@if [ -z "$(synth_json)" ]; then echo "FAIL $(LEAF_NAME): no synthesis command in tools/tools.mk"; exit 1; fi
	@echo "$(LEAF_NAME): synthesizing tk_tmr_reg, 8 bits, at the slow corner"
	@$(call synth_json,tk_tmr_reg,WIDTH=8 RESET_VALUE=8'ha5,$(LEAF_OUT)/tmr,rtl/tk_tmr_reg.v) || \
	{ tail -n 20 $(LEAF_OUT)/tmr.log; echo "FAIL $(LEAF_NAME): synthesis of tk_tmr_reg failed"; exit 1; }
	@$(PYTHON) $(LEAF_DIR)/tmr_netlist_check.py $(LEAF_OUT)/tmr.json tk_tmr_reg --expect :8 --voter || \
	{ echo "FAIL $(LEAF_NAME): tk_tmr_reg lost copies or its voter"; exit 1; }
	@echo "$(LEAF_NAME): synthesizing tk_fifo, 8 entries, with triplicated pointers"
	@$(call synth_json,tk_fifo,WIDTH=4 DEPTH=8 TMR_PTRS=1,$(LEAF_OUT)/fifo,rtl/tk_fifo.v rtl/tk_tmr_reg.v) || \
	{ tail -n 20 $(LEAF_OUT)/fifo.log; echo "FAIL $(LEAF_NAME): synthesis of tk_fifo failed"; exit 1; }
	@$(PYTHON) $(LEAF_DIR)/tmr_netlist_check.py $(LEAF_OUT)/fifo.json tk_fifo \
		--expect u_wr_ptr:3 --expect u_rd_ptr:3 --expect u_level:4 || \
	{ echo "FAIL $(LEAF_NAME): the FIFO pointer triplets lost copies"; exit 1; }
	@echo "PASS $(LEAF_NAME)"

# Compare the SEC-DED masks with those of the reference commit, renamed so that both elaborate
test-leaf_secded_masks: LEAF_NAME = leaf_secded_masks
test-leaf_secded_masks: LEAF_TOP = tk_secded_mask_tb
test-leaf_secded_masks: LEAF_FILES = rtl/tk_secded_enc.v rtl/tk_secded_dec.v \
	$(LEAF_OUT)/tk_secded_enc_ref.v $(LEAF_OUT)/tk_secded_dec_ref.v \
	$(LEAF_DIR)/tk_secded_mask_pair.sv $(LEAF_DIR)/tk_secded_mask_tb.sv
test-leaf_secded_masks: LEAF_RUN = vvp -n $(LEAF_OUT)/sim.vvp +name=$(LEAF_NAME)
test-leaf_secded_masks:
	@mkdir -p $(LEAF_OUT)
	@echo "$(LEAF_NAME): taking the reference encoder and decoder from commit $(LEAF_SECDED_REF)"
	@for unit in enc dec; do \
		git show $(LEAF_SECDED_REF):rtl/tk_secded_$$unit.v > $(LEAF_OUT)/ref_$$unit.v && \
		sed 's/^module tk_secded_'$$unit' /module tk_secded_'$$unit'_ref /' $(LEAF_OUT)/ref_$$unit.v \
			> $(LEAF_OUT)/tk_secded_$${unit}_ref.v && \
		grep -q '^module tk_secded_'$$unit'_ref ' $(LEAF_OUT)/tk_secded_$${unit}_ref.v || \
		{ echo "FAIL $(LEAF_NAME): no reference tk_secded_$$unit at commit $(LEAF_SECDED_REF)"; exit 1; }; \
	done
	$(leaf_icarus)
	$(leaf_simulate)
