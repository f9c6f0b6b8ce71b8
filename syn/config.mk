# Layout of one Tiaki-TRG unit

# Select the unit
UNIT ?= tk_cfg
UNIT_NETLIST ?= $(error UNIT_NETLIST names the synthesized netlist of $(UNIT))
SYN_DIR := $(dir $(abspath $(lastword $(MAKEFILE_LIST))))
include $(SYN_DIR)units.mk

export PLATFORM = ihp-sg13g2
export DESIGN_NAME = $(UNIT)
export DESIGN_NICKNAME = $(UNIT)
export SYNTH_NETLIST_FILES = $(UNIT_NETLIST)
export SDC_FILE = $(SYN_DIR)tk_top.sdc

# Time at the slow and fast corners
export CORNERS = slow fast
export SETUP_SLACK_MARGIN = 0.05

# Aim hold repair at 0.3 ns. The extracted wires of the routed layout take up to
# 0.07 ns of the slack that repair saw on the global routes, and 0.2 ns must remain.
export HOLD_SLACK_MARGIN = 0.3
export POST_CTS_TCL = $(SYN_DIR)hold_repair.tcl

# Add the SRAM macros
SRAM_DIR = $(PDK_ROOT)/ihp-sg13g2/libs.ref/sg13g2_sram
SRAM_MACROS = RM_IHPSG13_1P_64x64_c2_bm_bist RM_IHPSG13_1P_512x64_c2_bm_bist \
	RM_IHPSG13_2P_256x32_c2_bm_bist
export ADDITIONAL_LEFS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lef/$(m).lef)
export ADDITIONAL_GDS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/gds/$(m).gds)
export ADDITIONAL_SLOW_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_slow_1p08V_125C.lib)
export ADDITIONAL_FAST_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_fast_1p32V_m55C.lib)
export ADDITIONAL_TYP_LIBS = $(foreach m,$(SRAM_MACROS),$(SRAM_DIR)/lib/$(m)_typ_1p20V_25C.lib)

# Size the floorplan
export CORE_UTILIZATION = $(call pnr_utilization,$(UNIT))
export PLACE_DENSITY ?= 0.60
export MACRO_PLACE_HALO = 20 20
export PDN_TCL = $(SYN_DIR)pdn.tcl

# Run the layout
export NUM_CORES ?= 4
export OR_SEED ?= 1
