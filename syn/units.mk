# Units laid out alone
# The rate memory of the health monitor (tk_health_rate) is laid out alone at
# full size, because the monitor is laid out at the proof size, where the memory
# is held in flip-flops. Only this layout places the two-port macros.

PNR_UNITS := tk_input_cond tk_link_rx tk_health_mon tk_coinc tk_spike_enc tk_neuron_l1 \
	tk_neuron_l2 tk_trigger tk_counters tk_cfg tk_fault_mgr tk_evt_out tk_health_rate

# Build each unit at full size if its full-size netlist is under 40,000 cells,
# and the others at the proof size
PNR_PROOF_UNITS := tk_health_mon tk_coinc tk_neuron_l1 tk_neuron_l2 tk_cfg
pnr_defines = $(if $(filter $(PNR_PROOF_UNITS),$(1)),TK_PROOF,)

# Require timed paths from the asynchronous inputs (readout_i, busy_i and
# pps_i) in the sign-off reports of these units
PNR_ASYNC_UNITS := tk_input_cond tk_trigger tk_counters

# Upset every unit that holds triplicated registers
GATES_UPSET_UNITS := $(filter-out tk_health_rate,$(PNR_UNITS))

# Macros that the layouts must hold between them
PNR_MACROS := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist

# Give the layer-2 unit room for a row of its 784 um wide weight macros
pnr_utilization = $(if $(filter tk_neuron_l2,$(1)),20,35)

# Aim hold repair at 0.3 ns, and at 0.4 ns in layer 1, whose weight macro data
# pins lose up to 0.12 ns of hold slack from the global routes to the extracted wires
pnr_hold_margin = $(if $(filter tk_neuron_l1,$(1)),0.4,0.3)
