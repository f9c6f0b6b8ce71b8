# Link receiver unit test

BUILD ?= build
VERILATOR ?= verilator

include dv/unit/run.mk

TESTS += link_rx

LINK_RX_RTL := rtl/tk_link_rx.v rtl/tk_crc8.v rtl/tk_tmr_reg.v
LINK_RX_TB := dv/unit/link_rx/tb_link_rx.sv dv/checkers/tk_link_rx_chk.sv
LINK_RX_SEED ?= 1

$(BUILD)/link_rx/link_rx/Vtb_link_rx: $(LINK_RX_RTL) $(LINK_RX_TB) rtl/tk_defs.vh
	@mkdir -p $(@D)
	@echo "Building link_rx in $(@D)"
	$(VERILATOR) --binary --timing --assert -Wall -Irtl --top-module tb_link_rx -Mdir $(@D)/obj \
		-o ../Vtb_link_rx -j $(UNIT_JOBS) $(UNIT_NO_OPT) $(COV_VFLAGS) $(LINK_RX_RTL) $(LINK_RX_TB) > $(@D)/build.log 2>&1 \
		|| (tail -n 30 $(@D)/build.log; echo "FAIL link_rx: build failed"; exit 1)

.PHONY: test-link_rx
test-link_rx: $(BUILD)/link_rx/link_rx/Vtb_link_rx
	$(call unit_run,link_rx,$(BUILD)/link_rx/link_rx/run.log,cd $(BUILD)/link_rx/link_rx && ./Vtb_link_rx +seed=$(LINK_RX_SEED) \
		+verilator+quiet $(call cov_file,link_rx))
