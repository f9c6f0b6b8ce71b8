# Tiaki-TRG build and verification

SHELL := /bin/bash

BUILD ?= build
TOP ?= tk_top
JOBS ?= $(shell nproc)
# Compile jobs of one unit simulator build
UNIT_JOBS ?= 2
# Unit simulators whose runs take seconds compile their per-cycle C++ without
# optimization, since at -Os the build costs many times what the runs save
UNIT_NO_OPT := -MAKEFLAGS OPT_FAST=-O0

VERILATOR ?= verilator
IVERILOG ?= iverilog
SLANG ?= slang
PYTHON ?= python3

RTL_F := rtl/tk_top.f
PROOF_F := rtl/tk_proof.f
# SRAM macro models stand in for the PDK's macros in lint and simulation
MACRO_MODELS := $(wildcard dv/models/RM_*.v)

# Verilator line and branch coverage in every test build, so that make test
# and make coverage share one set of simulators and runs
COVERAGE ?= 1
COV_DIR := $(BUILD)/coverage
COV_DATA := $(abspath $(COV_DIR))/data
COV_VLT := $(COV_DIR)/exclusions.vlt
COV_VFLAGS := $(if $(filter 1,$(COVERAGE)),--coverage-line --coverage-user $(COV_VLT))
cov_file = $(if $(filter 1,$(COVERAGE)),+verilator+coverage+file+$(COV_DATA)/$(1).dat)

# Create the data folder up front, since a simulator that cannot write its
# coverage file fails the test. Write the coverage exclusions as a Verilator
# file on every run, so that its line numbers follow the sources. The runs that
# make test starts skip the write (COV_VLT_WRITTEN), because make test wrote the
# file once before them.
ifeq ($(COVERAGE),1)
$(shell mkdir -p $(COV_DATA))
ifneq ($(COV_VLT_WRITTEN),1)
COV_VLT_ERROR := $(shell $(PYTHON) dv/coverage/report.py --write-vlt $(COV_VLT))
$(if $(COV_VLT_ERROR),$(error $(COV_VLT_ERROR)))
endif
endif

# Cache compiled C++ across simulators, mutant copies and runs
CCACHE := $(shell command -v ccache 2>/dev/null)
ifneq ($(CCACHE),)
export OBJCACHE ?= $(CCACHE)
export CCACHE_DIR ?= $(abspath $(BUILD))/ccache
endif

include tools/tools.mk
include tools/pnr.mk

TESTS :=
TESTS_FIRST :=
PREBUILD :=
-include dv/unit/*/unit.mk
-include dv/model/model.mk
-include dv/tb/tb.mk
-include sw/sw.mk
-include formal/formal.mk
-include tools/tb_team.mk
-include tools/formal_sim.mk

# Rebuild the coverage simulators when the exclusions change
ifeq ($(COVERAGE),1)
$(filter $(BUILD)/%,$(filter-out $(BUILD)/model/%,$(PREBUILD))) $(TB_VLT): $(COV_VLT)
endif

# Start the longest runs first, so that the last jobs end together. The order
# is that of their times in a CI run on 2 cores, builds inside a test included.
TESTS_FIRST += neural tb_upset_100k tb_short_icarus tb_upset_health tb_flush_phases tb_rate_50k \
	tb_upset_weight_port tb_acceptance_97 tb_upset_apb tb_upset_membranes tb_upset_neuron_datapath \
	tb_upset_spike_drop tb_smoke_teamsim tb_periodic_chatter tb_stuck_readout tb_upset_cfg_copy tb_pps \
	tb_upset_link_lock tb_upset tb_periodic_setup tb_neural tb_a_dead_b_chatters tb_upset_logs \
	tb_upset_sequencers coinc_random tb_random_5 tb_dark_pulses tb_hot_readout tb_upset_tower_delay \
	health_mon tb_busy_upsets tb_upset_flags health_mon_random coinc_directed

.PHONY: all lint lint-verilator lint-slang test elab clean \
	$(addprefix lint-verilator-,$(LINT_BUILDS)) $(addprefix lint-slang-,$(LINT_BUILDS))

all: lint test elab

# Lint every shipped build, each check a target of its own so that they can run
# in parallel
LINT_BUILDS := shipped proof
LINT_F_shipped := $(RTL_F)
LINT_F_proof := $(PROOF_F)

lint: lint-verilator lint-slang
lint-verilator: $(addprefix lint-verilator-,$(LINT_BUILDS))
lint-slang: $(addprefix lint-slang-,$(LINT_BUILDS))

$(addprefix lint-verilator-,$(LINT_BUILDS)): lint-verilator-%:
	@echo "lint: verilator -Wall on the $* build"
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl --top-module $(TOP) -f $(LINT_F_$*) \
		$(addprefix -v ,$(MACRO_MODELS)) dv/lint/waivers.vlt > $(BUILD)/lint/verilator_$*.log 2>&1; \
		rc=$$?; cat $(BUILD)/lint/verilator_$*.log; test $$rc -eq 0

# slang waivers, each with its reason:
#   unused-net, unused-but-set-net: the unused_* nets that collect bits no logic reads on
#     purpose (the form Verilator's unused check accepts), and FIFO status that only a bound
#     checker reads
#   unused-subroutine: constant functions of the shared configuration map, included whole
#     where a module needs only some of them
#   unused-port: tk_coinc takes the whole link bundle of tk_top and needs neither the frame
#     strobe nor the front-end flags, which the tower state already folds in
#   arith-op-mismatch: part-select bases that multiply a slot number by a parameter, in
#     tk_cfg_regs and tk_neuron_out. A second pass checks this warning alone in every
#     other file, because slang waives a warning by file only in that form.
SLANG_WAIVERS := -Wno-unused-net -Wno-unused-but-set-net -Wno-unused-subroutine \
	-Wno-unused-port -Wno-arith-op-mismatch
SLANG_ARITH_FILES := rtl/tk_cfg_regs.v,rtl/tk_neuron_out.v

$(addprefix lint-slang-,$(LINT_BUILDS)): lint-slang-%:
	@echo "lint: slang on the $* build"
	@mkdir -p $(BUILD)/lint
	$(SLANG) --top $(TOP) -Irtl -f $(LINT_F_$*) $(MACRO_MODELS) -Weverything $(SLANG_WAIVERS) \
		> $(BUILD)/lint/slang_$*.log 2>&1; rc=$$?; cat $(BUILD)/lint/slang_$*.log; test $$rc -eq 0
	@grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang_$*.log || \
		{ echo "lint: slang warnings in the $* build"; exit 1; }
	$(SLANG) --top $(TOP) -Irtl -f $(LINT_F_$*) $(MACRO_MODELS) -Wnone -Warith-op-mismatch \
		--suppress-warnings $(SLANG_ARITH_FILES) > $(BUILD)/lint/slang_arith_$*.log 2>&1; \
		rc=$$?; cat $(BUILD)/lint/slang_arith_$*.log; test $$rc -eq 0
	@grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang_arith_$*.log || \
		{ echo "lint: slang arith-op-mismatch warnings in the $* build"; exit 1; }

# Slips planted in a copy of the RTL, which the waivers above must not hide
TESTS += lint_planted

.PHONY: test-lint_planted
test-lint_planted:
	@$(PYTHON) dv/lint/planted.py --build $(BUILD)/lint_planted

# Build the top-level simulator first on every core, with the event files written
# beside it, then the unit simulators one compile job each, so that the builds never
# share the cores with each other. The tests then run in parallel, the long ones
# first, and a unit simulator built inside a test takes one compile job.
PREBUILD_STIMS = $(filter $(BUILD)/model/%,$(PREBUILD))
PREBUILD_UNITS = $(filter-out tb-build $(BUILD)/model/%,$(PREBUILD))

test-build:
	@mkdir -p $(BUILD)/logs
	@echo "test: building the top-level simulator on $(JOBS) jobs, and the event files"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j 2 TB_JOBS=$(JOBS) $(filter tb-build,$(PREBUILD)) $(PREBUILD_STIMS) || exit 1; \
	echo "test: top-level simulator and event files took $$(( $$(date +%s) - start )) s"
	@echo "test: building the unit simulators on $(JOBS) jobs"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -j $(JOBS) UNIT_JOBS=1 $(PREBUILD_UNITS) || exit 1; \
	echo "test: unit simulators took $$(( $$(date +%s) - start )) s"

test: test-build
	@rm -rf $(COV_DATA) $(BUILD)/logs/summary.txt && mkdir -p $(COV_DATA)
	COV_VLT_WRITTEN=1 UNIT_JOBS=1 $(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) --timeout 3600 \
		--known dv/known_failures.txt --first "$(TESTS_FIRST)" \
		--summary $(BUILD)/logs/summary.txt $(TESTS)

test-%-only:
	@$(MAKE) --no-print-directory test-$*

# Elaborate the whole design in synthesis and refuse latches, loops and bad nets
elab: elab-shipped elab-proof

clean:
	rm -rf $(BUILD)

# Line, branch and cover point coverage of the test runs. Tests that run in no
# Verilator build leave no data, and neither does leaf_fifo_chk, which must stop
# on a failed assertion.
COV_NO_DATA := model_selftest regs_header regs_header_cc leaf_tmr_keep leaf_fifo_chk leaf_secded_masks tb_smoke_teamsim \
	formal_props_teamsim lint_planted \
	%_iv %_icarus
COV_TESTS = $(filter-out $(COV_NO_DATA),$(TESTS))

.PHONY: coverage coverage-report

coverage: test
	@$(MAKE) --no-print-directory coverage-report

coverage-report:
	$(PYTHON) dv/coverage/report.py --data $(COV_DATA) --out $(COV_DIR) \
		--known dv/known_failures.txt $(COV_TESTS)

# One-line RTL mutants of the units that have joined CI. A row's test that runs
# longer than MUTANT_TIMEOUT seconds is an error, and its proof gets twice that.
MUTANT_TIMEOUT ?= 1800

.PHONY: mutants
mutants:
	UNIT_JOBS=1 $(PYTHON) dv/mutants/mutants.py run --ci --build $(BUILD) --jobs $(JOBS) --timeout $(MUTANT_TIMEOUT) \
		--known dv/known_failures.txt

# Continuous integration: the README's test command. The simulators are built
# first and alone. Lint, elaboration and the proofs then run beside the tests,
# each into its own log. On fewer than four cores they run one after another
# with one job each, so that the tests keep most of the cores. Coverage reads
# the runs of make test, and the mutants start once the tests have filled the
# compiler cache. Every stage runs even when an earlier one fails.
CI_DIR := $(BUILD)/ci
CI_SIDE := lint elab formal
CI_LATE := coverage-report mutants
CI_FEW_CORES := $(filter 1 2 3,$(JOBS))
CI_SIDE_JOBS := $(if $(CI_FEW_CORES),1,$(JOBS))

.PHONY: ci ci-side test-build $(addprefix ci-,build $(CI_SIDE) test $(CI_LATE))

ci:
	@rm -rf $(CI_DIR) && mkdir -p $(CI_DIR)
	@echo "ci: $(JOBS) jobs, logs in $(CI_DIR)"
	@$(MAKE) --no-print-directory ci-build
	@$(MAKE) --no-print-directory -j 2 ci-side ci-test
	@$(MAKE) --no-print-directory $(addprefix ci-,$(CI_LATE))
	@echo "ci: results"
	@failed=0; \
	for stage in build $(CI_SIDE) test $(CI_LATE); do \
		if [ -f $(CI_DIR)/$$stage.result ]; then cat $(CI_DIR)/$$stage.result; \
		else echo "FAIL $$stage: no result"; fi; \
		grep -q '^PASS' $(CI_DIR)/$$stage.result 2>/dev/null || failed=1; \
	done; \
	cat $(BUILD)/logs/summary.txt 2>/dev/null || echo "0 passed, 1 failed"; \
	exit $$failed

ci-side:
	@$(MAKE) --no-print-directory -j $(if $(CI_FEW_CORES),1,3) $(addprefix ci-,$(CI_SIDE)) \
		CI_JOBS=$(CI_SIDE_JOBS)

# Run one stage and record its verdict and time. The tests print as they run.
$(addprefix ci-,build $(CI_SIDE) $(CI_LATE)): ci-%:
	@echo "ci: $* started"
	@start=$$(date +%s); \
	stage=$*; [ $$stage = build ] && stage=test-build; \
	if $(MAKE) --no-print-directory $(if $(CI_JOBS),-j $(CI_JOBS) FORMAL_JOBS=$(CI_JOBS)) $$stage \
		> $(CI_DIR)/$*.log 2>&1; then verdict=PASS; else verdict=FAIL; fi; \
	line="$$verdict $* in $$(( $$(date +%s) - start )) s, log $(CI_DIR)/$*.log"; \
	echo "$$line" > $(CI_DIR)/$*.result; echo "ci: $$line"; \
	if [ $$verdict = FAIL ]; then tail -n 15 $(CI_DIR)/$*.log; fi

ci-test:
	@start=$$(date +%s); \
	if $(MAKE) --no-print-directory test 2>&1 | tee $(CI_DIR)/test.log; test $${PIPESTATUS[0]} -eq 0; \
	then verdict=PASS; else verdict=FAIL; fi; \
	line="$$verdict test in $$(( $$(date +%s) - start )) s, log $(CI_DIR)/test.log"; \
	echo "$$line" > $(CI_DIR)/test.result; echo "ci: $$line"
