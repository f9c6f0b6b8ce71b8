# Team tool commands: synthesis, simulation, layout and equivalence

GATESYN ?= gatesyn
POPPY ?= poppy
EQCHECK ?= eqcheck
LAYPNR ?= laypnr

PDK_ROOT ?= /opt/pdk
IHP_SRAM := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
IHP_STDCELL := $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_stdcell
SRAM_MACROS := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist RM_IHPSG13_2P_256x32_c2_bm_bist
SRAM_VERILOG := $(foreach m,$(SRAM_MACROS),$(IHP_SRAM)/verilog/$(m).v)

CELL_LIB_SLOW := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib

# Synthesize one module at the slow corner into a netlist and its JSON form.
# $(call synth_json,TOP,PARAM=VALUE ...,OUTPUT_STEM,FILES). Keep attributes are
# honoured by default; the option that ignores them must never be added here.
synth_json = $(GATESYN) --top $(1) --lib $(CELL_LIB_SLOW) $(foreach p,$(2),"-G$(p)") \
	-o $(3).v $(4) > $(3).log 2>&1 && \
	$(GATESYN) json --lib $(CELL_LIB_SLOW) --top $(1) -o $(3).json $(3).v >> $(3).log 2>&1

# Simulator command for the testbench: poppy sim, files from a list
POPPY_SIM = $(POPPY) sim

# Elaboration check: synthesis reads the whole design and refuses latches, loops,
# undriven and multiply driven nets. The SRAM macros are black boxes whose
# ports come from the simulation models.
GATESYN_LINT = $(GATESYN) lint --rules chip --no-latches --check-all \
	$(foreach m,$(SRAM_MACROS),--blackbox $(m)) $(foreach m,$(SRAM_MACROS),--ours dv/models/$(m).v)

.PHONY: elab-shipped elab-proof

elab-shipped:
	@mkdir -p $(BUILD)/elab
	@echo "elab: reading the shipped build in synthesis"
	$(GATESYN_LINT) --top $(TOP) -I rtl -f $(RTL_F) 2>&1 | tee $(BUILD)/elab/shipped.log; \
		test $${PIPESTATUS[0]} -eq 0
	@echo "PASS elab-shipped"

elab-proof:
	@mkdir -p $(BUILD)/elab
	@echo "elab: reading the proof build in synthesis"
	$(GATESYN_LINT) --top $(TOP) -I rtl -D TK_PROOF -f $(RTL_F) 2>&1 | tee $(BUILD)/elab/proof.log; \
		test $${PIPESTATUS[0]} -eq 0
	@echo "PASS elab-proof"

# Synthesis of the shipped build at the slow corner. The SRAM macro libraries
# come last, because the first library sets the time unit, and the technology
# LEF gives the wires in place of the wire load model.
SYN_OUT = $(BUILD)/syn
SYN_SDC ?= syn/tk_top.sdc
SYN_MARGIN_SDC ?= syn/synth_margin.sdc
SYN_MIN_SLACK ?= 0.5
IHP_SLOW_LIB := $(IHP_STDCELL)/lib/sg13g2_stdcell_slow_1p08V_125C.lib
IHP_TECH_LEF := $(IHP_STDCELL)/lef/sg13g2_tech.lef
SRAM_SLOW_LIBS := $(foreach m,$(SRAM_MACROS),$(IHP_SRAM)/lib/$(m)_slow_1p08V_125C.lib)
# 80 weight memories, the shadow set and the three coded words of the rate memory
SYN_MACRO_COUNTS := RM_IHPSG13_1P_64x64_c2_bm_bist:80,RM_IHPSG13_1P_512x64_c2_bm_bist:1,RM_IHPSG13_2P_256x32_c2_bm_bist:3
# Unit instances of the top whose worst paths are reported; the rest is glue
SYN_UNITS := u_input_cond,u_link_rx,u_health_mon,u_coinc,u_spike_enc,u_neuron_l1,u_neuron_l2,u_trigger,u_counters,u_evt_out,u_fault_mgr,u_cfg

.PHONY: synth

synth:
	@mkdir -p $(SYN_OUT)
	@echo "synth: synthesizing $(TOP) at the slow corner into $(SYN_OUT)"
	$(GATESYN) tools/synth.tcl $(SYN_OUT) $(SYN_SDC) $(SYN_MARGIN_SDC) $(SYN_MIN_SLACK) $(IHP_TECH_LEF) $(RTL_F) \
		$(SYN_MACRO_COUNTS) $(SYN_UNITS) $(IHP_SLOW_LIB) $(SRAM_SLOW_LIBS) 2>&1 | tee $(SYN_OUT)/synth.log; \
		test $${PIPESTATUS[0]} -eq 0

# Refuse to run when a team tool is missing
.PHONY: check-tools
check-tools:
	@for tool in $(GATESYN) $(POPPY); do \
		command -v $$tool >/dev/null || { echo "tools: $$tool is missing"; exit 1; }; \
	done
	@$(GATESYN) --version
	@$(POPPY) --version
