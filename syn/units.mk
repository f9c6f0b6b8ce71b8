# Units laid out alone

PNR_UNITS := tk_input_cond tk_link_rx tk_health_mon tk_coinc tk_spike_enc tk_neuron_l1 \
	tk_neuron_l2 tk_trigger tk_counters tk_cfg tk_fault_mgr tk_evt_out

# Build each unit at full size if its full-size netlist is under 40,000 cells,
# and the others at the proof size
PNR_PROOF_UNITS := tk_health_mon tk_coinc tk_neuron_l1 tk_neuron_l2 tk_cfg
pnr_defines = $(if $(filter $(PNR_PROOF_UNITS),$(1)),TK_PROOF,)

# Macros that the layouts must hold between them
PNR_MACROS := RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist

# Give the layer-2 unit room for a row of its 784 um wide weight macros
pnr_utilization = $(if $(filter tk_neuron_l2,$(1)),20,35)
