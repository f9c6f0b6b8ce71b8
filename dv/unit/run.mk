# Unit test runs

ifndef UNIT_RUN_MK
UNIT_RUN_MK := 1

# Error lines of the testbenches' own checks, of Verilator ($error, $fatal, failed
# assertions) and of Icarus
UNIT_ERROR_LINES := (^|[^[:alnum:]_])(ERROR|FATAL)([^[:alnum:]_]|$$)|%Error|%Fatal|Assertion failed|CHECK FAILED

# Run a unit simulator and judge it: $(1) test name, $(2) log file, $(3) command.
# The run passes only when the simulator exits with 0, its log holds the test's own
# PASS line and no FAIL line, and no line reports an error. A simulator that reaches
# $finish after a failure exits with 0, so the exit status alone proves nothing.
# The test's verdict lines are held back and exactly one verdict is printed last.
define unit_run
@mkdir -p $(dir $(2))
@rm -f $(2).rc
@{ ( $(3) ); echo $$? > $(2).rc; } 2>&1 | tee $(2) | grep --line-buffered -v -E '^(PASS|FAIL) $(1)(:|$$)' || true
@rc=$$(cat $(2).rc 2>/dev/null); \
	own_fail=$$(grep -E '^FAIL $(1)(:|$$)' $(2) | tail -n 1); \
	error=$$(grep -E '$(UNIT_ERROR_LINES)' $(2) | grep -v -E 'Verilog \$$stop$$' | head -n 1 | cut -c 1-160); \
	if [ -n "$$own_fail" ]; then \
		echo "$$own_fail"; exit 1; \
	elif [ -z "$$rc" ]; then \
		echo "FAIL $(1): simulator ended without a verdict (no exit status)"; exit 1; \
	elif [ "$$rc" -gt 128 ]; then \
		echo "FAIL $(1): simulator exit $$rc, killed by signal $$(( rc - 128 )): $${error:-no message}"; exit 1; \
	elif [ "$$rc" != 0 ]; then \
		echo "FAIL $(1): simulator exit $$rc: $${error:-no message}"; exit 1; \
	elif [ -n "$$error" ]; then \
		echo "FAIL $(1): error line in a run that exited with 0: $$error"; exit 1; \
	elif ! grep -q -x 'PASS $(1)' $(2); then \
		echo "FAIL $(1): simulator ended without a verdict (exit 0)"; exit 1; \
	fi; \
	echo "PASS $(1)"
endef

endif
