# Layout, equivalence and gate-level targets: synthesis by gatesyn, the stock
# OpenROAD flow on laypnr, eqcheck and poppy. Included after tools.mk.

FLOW_HOME ?= /opt/orfs/flow
LAYPNR_EXE = $(shell command -v $(LAYPNR))
PNR_DIR := $(BUILD)/pnr
PNR_CONFIG := $(abspath syn/config.mk)
PNR_CORES ?= 4
RTL_SOURCES = $(shell sed -n 's,^\(rtl/.*\.v\)$$,\1,p' $(RTL_F))

include syn/units.mk

# Run one make call of the flow on a unit
pnr_flow = env -u MAKEFLAGS -u MAKELEVEL $(MAKE) --no-print-directory -C $(PNR_DIR)/$(1) \
	-f $(FLOW_HOME)/Makefile DESIGN_CONFIG=$(PNR_CONFIG) UNIT=$(1) NUM_CORES=$(PNR_CORES) \
	UNIT_NETLIST=$(abspath $(PNR_DIR)/$(1)/synth/$(1).v) OPENROAD_EXE=$(LAYPNR_EXE)

pnr_results = $(PNR_DIR)/$(1)/results/ihp-sg13g2/$(1)/base
pnr_reports = $(PNR_DIR)/$(1)/reports/ihp-sg13g2/$(1)/base

.PHONY: pnr equiv $(addprefix pnr-,$(PNR_UNITS)) $(addprefix pnr-reports-,$(PNR_UNITS)) \
	$(addprefix equiv-,$(PNR_UNITS))

comma := ,
space := $(subst ,, )

# Lay out every unit one after the other, prove each routed netlist, then check
# all reports. A unit that stops leaves its reports missing, which the check refuses.
pnr:
	@for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory pnr-$$unit || echo "pnr: $$unit stopped"; \
	done
	@$(MAKE) --no-print-directory equiv; status=$$?; \
	$(PYTHON) syn/check_layout.py --macros $(subst $(space),$(comma),$(PNR_MACROS)) \
		--async-units $(subst $(space),$(comma),$(PNR_ASYNC_UNITS)) \
		$(foreach u,$(PNR_UNITS),$(call pnr_reports,$(u))) || status=1; \
	exit $$status

$(addprefix pnr-,$(PNR_UNITS)): pnr-%:
	@rm -rf $(PNR_DIR)/$* && mkdir -p $(PNR_DIR)/$*/synth
	@echo "pnr: synthesizing $* ($(or $(call pnr_defines,$*),full size))"
	@DESIGN_NAME=$* PNR_CORES=$(PNR_CORES) $(GATESYN) tools/unit_synth.tcl $(PNR_DIR)/$*/synth $* syn/tk_top.sdc $(IHP_TECH_LEF) \
		$(RTL_F) "$(call pnr_defines,$*)" "" $(IHP_SLOW_LIB) $(SRAM_SLOW_LIBS) > $(PNR_DIR)/$*/synth.log 2>&1 \
		|| { tail -n 20 $(PNR_DIR)/$*/synth.log; echo "pnr: synthesis of $* failed"; exit 1; }
	@grep "^unit_synth: $* has" $(PNR_DIR)/$*/synth.log
	@echo "pnr: laying out $* on $(PNR_CORES) cores, log in $(PNR_DIR)/$*/flow.log"
	@$(call pnr_flow,$*) > $(PNR_DIR)/$*/flow.log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/$*/flow.log; echo "pnr: layout of $* failed"; exit 1; }
	@grep -A 30 "^Log .*Elapsed" $(PNR_DIR)/$*/flow.log | grep "^Total" || true
	@$(MAKE) --no-print-directory pnr-reports-$*

# Synthesize every unit alone at full size and print its cell count, which
# decides whether syn/units.mk lays it out at full or at proof size
.PHONY: unit-sizes

unit-sizes:
	@for unit in $(PNR_UNITS); do \
		mkdir -p $(PNR_DIR)/sizes/$$unit; \
		PNR_CORES=$(PNR_CORES) $(GATESYN) tools/unit_synth.tcl $(PNR_DIR)/sizes/$$unit $$unit syn/tk_top.sdc \
			$(IHP_TECH_LEF) $(RTL_F) "" "" $(IHP_SLOW_LIB) $(SRAM_SLOW_LIBS) > $(PNR_DIR)/sizes/$$unit.log 2>&1 \
			|| { tail -n 20 $(PNR_DIR)/sizes/$$unit.log; echo "unit-sizes: synthesis of $$unit failed"; exit 1; }; \
		grep "^unit_synth: $$unit has" $(PNR_DIR)/sizes/$$unit.log || { echo "unit-sizes: no cell count for $$unit"; exit 1; }; \
	done

# Write the sign-off figures of a routed unit
$(addprefix pnr-reports-,$(PNR_UNITS)): pnr-reports-%:
	@echo "pnr: sign-off figures of $*"
	@$(call pnr_flow,$*) run RUN_SCRIPT=$(abspath syn/signoff.tcl) RUN_LOG_NAME_STEM=signoff \
		> $(PNR_DIR)/$*/signoff.log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/$*/signoff.log; echo "pnr: sign-off figures of $* failed"; exit 1; }
	@$(call pnr_flow,$*) run RUN_SCRIPT=$(abspath tools/wiring.tcl) RUN_LOG_NAME_STEM=wiring \
		> $(PNR_DIR)/$*/wiring.log 2>&1 \
		|| { tail -n 30 $(PNR_DIR)/$*/wiring.log; echo "pnr: wiring check of $* failed"; exit 1; }
	@cat $(call pnr_reports,$*)/signoff.rpt $(call pnr_reports,$*)/wiring.rpt

# Equivalence of each routed netlist with its RTL. eqcheck refuses inputs in its
# working folder and paths through links, so the inputs go one folder below.
EQ_BUDGET_S ?= 1200

equiv:
	@status=0; for unit in $(PNR_UNITS); do \
		$(MAKE) --no-print-directory equiv-$$unit || status=1; \
	done; exit $$status

$(addprefix equiv-,$(PNR_UNITS)): equiv-%:
	@test -f $(call pnr_results,$*)/6_final.v || { echo "eqcheck: no routed netlist of $*, run make pnr-$*"; exit 1; }
	@rm -rf $(PNR_DIR)/$*/eq && mkdir -p $(PNR_DIR)/$*/eq/in
	@echo "eqcheck: writing the reference of $*"
	@$(GATESYN) ref --top $* $(addprefix -D,$(call pnr_defines,$*)) -I rtl --lib $(IHP_SLOW_LIB) \
		$(addprefix --blackbox ,$(SRAM_MACROS)) --findings $(PNR_DIR)/$*/eq/in/ref.found \
		-o $(PNR_DIR)/$*/eq/in/ref.v $(RTL_SOURCES) $(MACRO_MODELS) \
		> $(PNR_DIR)/$*/eq/ref.log 2>&1 || { cat $(PNR_DIR)/$*/eq/ref.log; exit 1; }
	@cp $(call pnr_results,$*)/6_final.v $(PNR_DIR)/$*/eq/in/net.v
	@cp -r $(PNR_DIR)/$*/synth/stages $(PNR_DIR)/$*/eq/in/st
	@printf '%s\n' "input_paths:" "  - ['in/ref.v', 'in/ref.v.boxes']" "  - ['in/net.v', 'in/ref.v.boxes']" \
		"verilog_design1_top: '$*'" "verilog_design2_top: '$*'" "liberty_files: ['$(realpath $(IHP_SLOW_LIB))']" \
		"mode: replace" "golden_x: free" "coarse_cells: true" "clock: ['clk']" "hints: ['in/st']" \
		"budget_wall_s: $(EQ_BUDGET_S)" "report_json: 'report.json'" "log_file: 'eqcheck.log'" \
		> $(PNR_DIR)/$*/eq/job.yaml
	@echo "eqcheck: routed netlist of $* against its RTL"
	@cd $(PNR_DIR)/$*/eq && $(EQCHECK) --config job.yaml > run.log 2>&1; code=$$?; \
		grep "Verdict" run.log | sed 's/.*Verdict/Verdict/' | cut -c1-120; \
		if [ $$code -eq 0 ]; then echo "PASS equiv-$*"; else echo "FAIL equiv-$*: exit $$code"; exit 1; fi

# Gate-level runs in poppy, four-state from unknown values, with the PDK's cell
# models and without timing
GATES_DIR := $(BUILD)/gates
# Run the short case by default. The flat netlist runs at about 2 cycles a
# second in poppy, so the smoke case takes about an hour.
GATES_CASE ?= short
IHP_CELL_MODELS := $(IHP_STDCELL)/verilog/sg13g2_stdcell.v $(IHP_STDCELL)/verilog/sg13g2_udp.v
POPPY_GATES = $(POPPY) sim --threads 1 -nospecify -Irtl -Idv/tb $(addprefix -v ,$(IHP_CELL_MODELS)) $(MACRO_MODELS)

.PHONY: gates gates-tb gates-xstart gates-upset $(addprefix gates-upset-,$(GATES_UPSET_UNITS))

gates:
	@status=0; \
	$(MAKE) --no-print-directory gates-tb || status=1; \
	$(MAKE) --no-print-directory gates-xstart || status=1; \
	$(MAKE) --no-print-directory gates-upset || status=1; \
	exit $$status

$(SYN_OUT)/tk_top.v:
	@echo "gates: no full-size netlist in $(SYN_OUT), running make synth first"
	@$(MAKE) --no-print-directory synth

# Rename the netlist so that the shell in syn/gates can stand in for tk_top
$(GATES_DIR)/tk_top_gates.v: $(SYN_OUT)/tk_top.v
	@mkdir -p $(GATES_DIR)
	@sed 's/^module tk_top\s*(/module tk_top_gates(/' $< > $@
	@grep -q "^module tk_top_gates(" $@ || { echo "gates: no module tk_top in $<"; rm -f $@; exit 1; }

gates-tb: $(GATES_DIR)/tk_top_gates.v $(BUILD)/model/$(GATES_CASE).stim
	@echo "gates: top-level case $(GATES_CASE) on the full-size netlist"
	@$(TB_RUN) tb_gates_$(GATES_CASE) $(POPPY_GATES) $(GATES_DIR)/tk_top_gates.v syn/gates/tk_top.v \
		$(TB_SRC) $(TB_C) --top tb --seed $(TB_SEED) +name=tb_gates_$(GATES_CASE) \
		+stim=$(BUILD)/model/$(GATES_CASE).stim +exp=$(BUILD)/model/$(GATES_CASE).exp

gates-xstart: $(GATES_DIR)/tk_top_gates.v
	@echo "gates: reset from unknown state on the full-size netlist"
	@$(TB_RUN) tb_xstart $(POPPY_GATES) $(GATES_DIR)/tk_top_gates.v syn/gates/tk_top.v \
		syn/gates/tb_xstart.sv --top tb_xstart

# Single-copy upsets into each routed unit, in lockstep with its RTL
gates-upset:
	@status=0; for unit in $(GATES_UPSET_UNITS); do \
		$(MAKE) --no-print-directory gates-upset-$$unit || status=1; \
	done; exit $$status

$(addprefix gates-upset-,$(GATES_UPSET_UNITS)): gates-upset-%:
	@test -f $(call pnr_results,$*)/6_final.v || { echo "gates: no routed netlist of $*, run make pnr-$*"; exit 1; }
	@mkdir -p $(GATES_DIR)/upset_$*
	@$(PYTHON) syn/gates/upset_bench.py $* $(call pnr_results,$*)/6_final.v $(GATES_DIR)/upset_$* \
		|| { echo "FAIL tb_upset_$*"; exit 1; }
	@$(TB_RUN) tb_upset_$* $(POPPY_GATES) $(addprefix -D,$(call pnr_defines,$*)) --x-initial 0 -initreg 0 \
		$(RTL_SOURCES) $(GATES_DIR)/upset_$*/$*_routed.v $(GATES_DIR)/upset_$*/tb_upset_$*.sv --top tb_upset_$*
