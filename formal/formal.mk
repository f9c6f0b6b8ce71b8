# SymbiYosys proofs at the proof size

BUILD ?= build
SBY ?= sby

# Longest first, so that they start first
FORMAL_PROOFS := flight_fifo_bmc decision_latency_bmc flight_fifo decision_latency flight_code \
	atomic_commit live_dead flight_fill_cover watchdog_progress tmr_upset
FORMAL_DIR := $(BUILD)/formal
FORMAL_KNOWN ?= dv/known_failures.txt
FORMAL_TOOLS := $(SBY) yosys yosys-smtbmc yosys-abc yices-smt2 bitwuzla timeout

# Run one proof per core, never more than the cores this process may use
FORMAL_CORES := $(shell nproc 2>/dev/null || echo 1)
FORMAL_JOBS ?= $(FORMAL_CORES)
FORMAL_JOBS_RUN = $(shell echo $$(( $(FORMAL_JOBS) < $(FORMAL_CORES) ? $(FORMAL_JOBS) : $(FORMAL_CORES) )))

# Time limit of each proof
FORMAL_TIMEOUT ?= 900

.PHONY: formal formal-run formal-tools $(addprefix formal-,$(FORMAL_PROOFS))

# Run every proof in parallel, then list the results. A proof that does not pass counts
# as a known failure when dv/known_failures.txt lists it as formal_<proof> with a reason.
formal: formal-tools
	@mkdir -p $(FORMAL_DIR)
	@rm -f $(addprefix $(FORMAL_DIR)/,$(addsuffix .result,$(FORMAL_PROOFS)))
	@echo "formal: $(words $(FORMAL_PROOFS)) proofs, $(FORMAL_JOBS_RUN) at a time"
	@start=$$(date +%s); \
	$(MAKE) --no-print-directory -f $(firstword $(MAKEFILE_LIST)) -j $(FORMAL_JOBS_RUN) formal-run; \
	echo "formal: all proofs ended after $$(( $$(date +%s) - start )) s"
	@failed=0; known=0; \
	for proof in $(FORMAL_PROOFS); do \
	  if [ -f $(FORMAL_DIR)/$$proof.result ]; then cat $(FORMAL_DIR)/$$proof.result; \
	  else echo "FAIL $$proof: no result"; fi; \
	  if ! grep -q '^PASS ' $(FORMAL_DIR)/$$proof.result 2>/dev/null; then \
	    reason=$$(sed -n "s/^formal_$$proof //p" $(FORMAL_KNOWN) 2>/dev/null); \
	    if [ -n "$$reason" ]; then echo "KNOWN FAIL $$proof: $$reason"; known=$$((known + 1)); \
	    else failed=$$((failed + 1)); fi; \
	  fi; \
	done; \
	if [ $$failed -ne 0 ]; then \
	  echo "FAIL formal: $$failed of $(words $(FORMAL_PROOFS)) proofs did not pass"; exit 1; \
	elif [ $$known -ne 0 ]; then echo "PASS formal, with $$known known failures"; \
	else echo "PASS formal"; fi

# Refuse to start when a prover is missing
formal-tools:
	@for tool in $(FORMAL_TOOLS); do \
	  command -v $$tool > /dev/null || { echo "FAIL formal: $$tool not found"; exit 1; }; \
	done

formal-run: $(addprefix formal-,$(FORMAL_PROOFS))

# Run one proof and write its result line. A prove task is unbounded and a bmc task is
# bounded by the depth in its .sby file. A time-out, an error or an undecided proof fails.
# The time-out stops the whole process group, solvers included.
$(addprefix formal-,$(FORMAL_PROOFS)): formal-%:
	@mkdir -p $(FORMAL_DIR)
	@echo "formal: $* started, log in $(FORMAL_DIR)/$*.log"
	@mode=$$(sed -n 's/^mode *//p' formal/$*/$*.sby); depth=$$(sed -n 's/^depth *//p' formal/$*/$*.sby); \
	if [ "$$mode" = prove ]; then scope=unbounded; else scope="bounded, depth $$depth cycles"; fi; \
	rm -rf $(FORMAL_DIR)/$*; start=$$(date +%s); \
	timeout $(FORMAL_TIMEOUT) $(SBY) -f -d $(FORMAL_DIR)/$* formal/$*/$*.sby > $(FORMAL_DIR)/$*.log 2>&1; rc=$$?; \
	seconds=$$(( $$(date +%s) - start )); \
	status=$$(awk 'NR == 1 {print $$1}' $(FORMAL_DIR)/$*/status 2>/dev/null); \
	if [ $$rc -eq 0 ] && [ "$$status" = PASS ]; then line="PASS $*: $$scope, $$seconds s"; \
	elif [ $$rc -eq 124 ]; then line="FAIL $*: timed out after $(FORMAL_TIMEOUT) s ($$scope)"; \
	else line="FAIL $*: $${status:-ERROR} (sby exit $$rc, $$scope, $$seconds s)"; fi; \
	echo "$$line" > $(FORMAL_DIR)/$*.result; echo "formal: $$line"
