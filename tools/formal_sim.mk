# Proof harnesses and the property checkers in the team's simulator (poppy), from random
# start state of the trigger's queue. Included after dv/tb/tb.mk.

TESTS += formal_props_teamsim

FORMAL_SIM_SEED ?= 1
FORMAL_SIM_CYCLES ?= 20000

.PHONY: test-formal_props_teamsim
test-formal_props_teamsim: formal/sim/props_tb.f formal/sim/props_tb.sv dv/checkers/tk_props_chk.sv
	@dv/tb/run_tb.sh formal_props_teamsim $(POPPY_SIM) -f formal/sim/props_tb.f --top props_tb \
		--seed $(FORMAL_SIM_SEED) --two-state=random:$(FORMAL_SIM_SEED) --two-state-module tk_trigger \
		+cycles=$(FORMAL_SIM_CYCLES)
