# Tiaki-TRG build and verification

SHELL := /bin/bash

BUILD ?= build
TOP ?= tk_top
JOBS ?= $(shell nproc)

VERILATOR ?= verilator
IVERILOG ?= iverilog
SLANG ?= slang
PYTHON ?= python3

RTL_F := rtl/tk_top.f
PROOF_F := rtl/tk_proof.f
# SRAM macro models stand in for the PDK's macros in lint and simulation
MACRO_MODELS := $(wildcard dv/models/RM_*.v)

include tools/tools.mk
include tools/pnr.mk

TESTS :=
PREBUILD :=
-include dv/unit/*/unit.mk
-include dv/model/model.mk
-include dv/tb/tb.mk
-include sw/sw.mk
-include formal/formal.mk
-include tools/tb_team.mk
-include tools/formal_sim.mk

.PHONY: all lint lint-verilator lint-slang test elab clean

all: lint test elab

# Lint every shipped build
lint: lint-verilator lint-slang

lint-verilator:
	@echo "lint: verilator -Wall on the shipped build"
	@mkdir -p $(BUILD)/lint
	$(VERILATOR) --lint-only -Wall -Irtl --top-module $(TOP) -f $(RTL_F) \
		$(addprefix -v ,$(MACRO_MODELS)) dv/lint/waivers.vlt 2>&1 | tee $(BUILD)/lint/verilator.log; \
		test $${PIPESTATUS[0]} -eq 0
	@echo "lint: verilator -Wall on the proof build"
	$(VERILATOR) --lint-only -Wall -Irtl --top-module $(TOP) -f $(PROOF_F) \
		$(addprefix -v ,$(MACRO_MODELS)) dv/lint/waivers.vlt 2>&1 | tee $(BUILD)/lint/verilator_proof.log; \
		test $${PIPESTATUS[0]} -eq 0

# slang waivers, each with its reason:
#   unused-net, unused-but-set-net: the unused_* nets that collect bits no logic reads on
#     purpose (the form Verilator's unused check accepts), and FIFO status that only a bound
#     checker reads
#   unused-subroutine: constant functions of the shared configuration map, included whole
#     where a module needs only some of them
#   unused-port: tk_coinc takes the whole link bundle of tk_top and needs neither the frame
#     strobe nor the front-end flags, which the tower state already folds in
#   arith-op-mismatch: part-select bases that multiply a slot number by a parameter
SLANG_WAIVERS := -Wno-unused-net -Wno-unused-but-set-net -Wno-unused-subroutine \
	-Wno-unused-port -Wno-arith-op-mismatch

lint-slang:
	@echo "lint: slang on the shipped and proof builds"
	@mkdir -p $(BUILD)/lint
	$(SLANG) --top $(TOP) -Irtl -f $(RTL_F) $(MACRO_MODELS) -Weverything $(SLANG_WAIVERS) \
		2>&1 | tee $(BUILD)/lint/slang.log; test $${PIPESTATUS[0]} -eq 0
	@grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang.log || \
		{ echo "lint: slang warnings in the shipped build"; exit 1; }
	$(SLANG) --top $(TOP) -Irtl -f $(PROOF_F) $(MACRO_MODELS) -Weverything $(SLANG_WAIVERS) \
		2>&1 | tee $(BUILD)/lint/slang_proof.log; test $${PIPESTATUS[0]} -eq 0
	@grep -q "0 errors, 0 warnings" $(BUILD)/lint/slang_proof.log || \
		{ echo "lint: slang warnings in the proof build"; exit 1; }

# Run every registered test in parallel
test:
	@mkdir -p $(BUILD)/logs
	@echo "test: building shared simulators and event files"
	$(if $(strip $(PREBUILD)),$(MAKE) --no-print-directory -j $(JOBS) $(PREBUILD))
	$(PYTHON) dv/run_tests.py --build $(BUILD) --jobs $(JOBS) \
		--known dv/known_failures.txt $(TESTS)

test-%-only:
	@$(MAKE) --no-print-directory test-$*

# Elaborate the whole design in synthesis and refuse latches, loops and bad nets
elab: elab-shipped elab-proof

clean:
	rm -rf $(BUILD)

# Continuous integration: the README's test command
.PHONY: ci
ci: lint test elab mutants formal

# One-line RTL mutants of the units that have joined CI
.PHONY: mutants
mutants:
	$(PYTHON) dv/mutants/mutants.py run --ci --build $(BUILD) --jobs $(JOBS)
