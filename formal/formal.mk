# SymbiYosys proofs at the proof size

BUILD ?= build
SBY ?= sby

FORMAL_PROOFS := tmr_upset live_dead watchdog_progress atomic_commit decision_latency flight_fifo
FORMAL_DIR := $(BUILD)/formal
FORMAL_JOBS ?= 4

.PHONY: formal formal-run $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof, up to four at a time, then list the results
formal:
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS) formal-run
	@failed=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$proof.result ]; then cat $(FORMAL_DIR)/$$proof.result; \
	  else echo "FAIL $$proof: no result"; fi; \
	  grep -q '^PASS ' $(FORMAL_DIR)/$$proof.result 2>/dev/null || failed=$$((failed + 1)); \
	done; \
	if [ $$failed -eq 0 ]; then echo "PASS formal"; \
	else echo "FAIL formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass"; exit 1; fi

formal-run: $(addprefix formal-,$(FORMAL_PROOFS))

# Run one proof and write its result line. The depth comes from the .sby file: a bmc
# task is bounded by it, and a prove task is unbounded.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $* started, log in $(FORMAL_DIR)/$*.log"
	@mode=$$(sed -n 's/^mode *//p' formal/$*/$*.sby); depth=$$(sed -n 's/^depth *//p' formal/$*/$*.sby); \
	if [ "$$mode" = prove ]; then scope=unbounded; else scope="bounded, depth $$depth"; fi; \
	$(SBY) -f -d $(FORMAL_DIR)/$* formal/$*/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then line="PASS $*: $$scope"; \
	else line="FAIL $*: $${status:-ERROR} (sby exit $$rc, $$scope)"; fi; \
	echo "$$line" > $(FORMAL_DIR)/$*.result; echo "formal: $$line"
