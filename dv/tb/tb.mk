# Top-level testbench tests

BUILD ?= build
VERILATOR ?= verilator
IVERILOG ?= iverilog
IVERILOG_VPI ?= iverilog-vpi
VVP ?= vvp
MODEL_PY ?= PYTHONPATH=dv/model python3

TB_DIR := dv/tb
TB_SRC := $(TB_DIR)/tb_top.sv
TB_INC := $(wildcard $(TB_DIR)/*.svh)
TB_C := $(TB_DIR)/tb_vpi.c
TB_RTL := $(shell sed -n 's,^\(rtl/.*\.v\)$$,\1,p' rtl/tk_top.f) $(wildcard rtl/*.vh)
TB_MACROS := $(wildcard dv/models/*.v)
TB_CHECKERS := $(wildcard dv/checkers/*.sv)
TB_SEED ?= 1
TB_RUN := $(TB_DIR)/run_tb.sh
# Optimize the per-cycle C++ only, in small functions, which the compiler takes
# in a fraction of the time. At -O0 the build is a minute shorter, but the
# cases run five times slower.
TB_OPT ?= -Os
TB_JOBS ?= $(or $(JOBS),4)
# A machine that builds several trees at once can name a lock file here, so
# that only one top-level simulator compiles at a time (each compile job takes
# over 1 GB)
TB_BUILD_LOCK ?=

# Model cases, each in its own test
TB_CASES := latency_96_w1 latency_96_w32 latency_192_w1 latency_192_w32 latency_255_w1 \
	latency_255_w32 min_spacing limits_min limits_max limits_tiles_late limits_towers_late \
	one_particle_w1_s1 one_particle_w1_s8 one_particle_w1_s32 one_particle_w4_s1 \
	one_particle_w4_s8 one_particle_w4_s32 one_particle_w8_s1 one_particle_w8_s8 \
	one_particle_w8_s32 one_particle_w32_s1 one_particle_w32_s8 one_particle_w32_s32 prescale \
	decision_classes busy_long backpressure rate_50k high_rate_mode \
	commit_in_flight dark_pulses hot_readout stuck_readout a_dead_b_chatters \
	crc_error_mid_event seq_error lock_loss_relock acceptance_97 random_0 random_1 random_2 \
	random_3 random_4 random_5 random_6 random_7 neural neural_hold_edge storm smoke pps

# Cases written for coverage holes
TB_CASES += busy_upset storm_saturate

# Legal configuration changes at the edges of the time tag and glitch filter rules
TB_CASES += nominal_lowered width_raised_high

# HM_STATUS reads that meet a window-ending visit
TB_CASES += hm_status_timing

# New time tag limits used from the flywheel start and in the cycle of split limits
TB_CASES += nominal_at_flywheel_start tolerance_above_nominal

TESTS += $(addprefix tb_,$(TB_CASES)) tb_global_reset tb_upset

TB_VLT_DIR := $(BUILD)/tb/vlt
TB_VLT := $(TB_VLT_DIR)/Vtb
TB_VLT_FLAGS := --binary --timing --assert --vpi -Wno-fatal -Wno-lint -Wno-style \
	--x-initial unique --x-assign unique -Irtl -I$(TB_DIR) --top-module tb \
	--output-split-cfuncs 1000 -o Vtb -j $(TB_JOBS) -MAKEFLAGS OPT_FAST=$(TB_OPT) -MAKEFLAGS OPT_SLOW=-O0 \
	-MAKEFLAGS OPT_GLOBAL=$(TB_OPT) $(COV_VFLAGS)
TB_VLT_RUN_FLAGS := +verilator+rand+reset+2 +verilator+seed+$(TB_SEED)

# Verilator build with every bound checker
$(TB_VLT): $(TB_SRC) $(TB_INC) $(TB_C) $(TB_DIR)/tb.vlt $(TB_RTL) $(TB_MACROS) $(TB_CHECKERS) rtl/tk_top.f
	@mkdir -p $(TB_VLT_DIR)
	@echo "tb: building the top-level testbench in $(TB_VLT_DIR)"
	@$(if $(TB_BUILD_LOCK),flock $(TB_BUILD_LOCK)) $(VERILATOR) $(TB_VLT_FLAGS) --Mdir $(TB_VLT_DIR) -f rtl/tk_top.f $(TB_MACROS) \
		$(TB_CHECKERS) $(TB_DIR)/tb.vlt $(TB_SRC) $(TB_C) > $(TB_VLT_DIR).build.log 2>&1 \
		|| (tail -n 30 $(TB_VLT_DIR).build.log; echo "FAIL tb: Verilator build"; exit 1)
	@echo "tb: build done"

.PHONY: tb-build
tb-build: $(TB_VLT)

# Build the simulator and every event file once, before the parallel runs
PREBUILD += tb-build $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_CASES)))

# Check the simulator under a lock before each run. The runner starts many tests
# at once, and a source changed after the prebuild must be rebuilt only once.
tb_build_locked = mkdir -p $(BUILD)/tb && flock $(BUILD)/tb/vlt.lock \
	$(MAKE) -s --no-print-directory BUILD=$(BUILD) $(TB_VLT)

tb_run = $(tb_build_locked) && $(TB_RUN) $(1) $(TB_VLT) +name=$(1) +stim=$(BUILD)/model/$(2).stim \
	+exp=$(BUILD)/model/$(2).exp $(TB_VLT_RUN_FLAGS) $(call cov_file,$(1)) $(3)

$(addprefix test-tb_,$(TB_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

test-tb_global_reset: $(BUILD)/model/smoke.stim
	@$(call tb_run,tb_global_reset,smoke,+global_reset_at=3000)

# Global reset during a host commit, with a shadow read and a message held over it,
# and a shadow write in the first cycle after it. The cycle is fixed by the case.
TESTS += tb_global_reset_mid
PREBUILD += $(BUILD)/model/global_reset_mid.stim

test-tb_global_reset_mid: $(BUILD)/model/global_reset_mid.stim
	@$(call tb_run,tb_global_reset_mid,global_reset_mid,+global_reset_at=3800)

# The same case with the global reset in cycle 200, while INIT holds the first write
TESTS += tb_global_reset_init

test-tb_global_reset_init: $(BUILD)/model/global_reset_mid.stim
	@$(call tb_run,tb_global_reset_init,global_reset_mid,+global_reset_at=200)

# Global reset in the cycle after the setup phase of an ID read, with PSEL and PENABLE dropped
# at once as a master on the same rst_n does, so the slave answers with PSEL low
TESTS += tb_reset_transfer
PREBUILD += $(BUILD)/model/reset_transfer.stim

test-tb_reset_transfer: $(BUILD)/model/reset_transfer.stim
	@$(call tb_run,tb_reset_transfer,reset_transfer,+global_reset_at=1600 +global_reset_drop)

.PHONY: test-tb_reset_transfer

# Upsets every 250 cycles into triplets and weight words during the neural case, whose
# expectations are exact, and the full two million cycles under test-long
test-tb_upset: $(BUILD)/model/neural.stim
	@$(call tb_run,tb_upset,neural,+upset_every=250 +upset_kind=3 +upset_seed=7)

.PHONY: test-long test-tb_upset_2M
test-long: test-tb_upset_2M

test-tb_upset_2M: $(BUILD)/model/upset_2M.stim
	@$(call tb_run,tb_upset_2M,upset_2M,)

# The upset_100k case decides events across the wrap of the time base, so the
# 60,000 idle cycles that this case spends reaching it run under test-long only
.PHONY: test-tb_counter_wrap
test-long: test-tb_counter_wrap

test-tb_counter_wrap: $(BUILD)/model/counter_wrap.stim
	@$(call tb_run,tb_counter_wrap,counter_wrap,)

# Icarus: the testbench without checkers, with the helper as a VPI module
TB_IVL_DIR := $(BUILD)/tb/icarus

$(TB_IVL_DIR)/tb_vpi.vpi: $(TB_C)
	@mkdir -p $(TB_IVL_DIR)
	@cd $(TB_IVL_DIR) && $(IVERILOG_VPI) -DTB_VPI_SYSTF $(abspath $(TB_C)) > vpi.log 2>&1 \
		|| (cat vpi.log; echo "FAIL tb_icarus: VPI module build"; exit 1)

$(TB_IVL_DIR)/tb.vvp: $(TB_SRC) $(TB_INC) $(TB_DIR)/tb_vpi.sft $(TB_RTL) $(TB_MACROS) rtl/tk_top.f
	@mkdir -p $(TB_IVL_DIR)
	@echo "tb: compiling the testbench in Icarus"
	@start=$$(date +%s); \
	$(IVERILOG) -g2012 -DTB_SYSTF -Irtl -I$(TB_DIR) -s tb -o $@ -f rtl/tk_top.f $(TB_MACROS) $(TB_DIR)/tb_vpi.sft \
		$(TB_SRC) > $(TB_IVL_DIR)/build.log 2>&1 \
		|| { grep -m 30 error $(TB_IVL_DIR)/build.log; echo "FAIL tb_icarus: Icarus compile"; exit 1; }; \
	echo "tb: Icarus compile took $$(( $$(date +%s) - start )) s"

# The short case runs in make test and the smoke case in make test-long. Icarus
# runs the full block at 5 to 20 cycles per second, and its compile spends most
# of its time on the constant functions of the configuration map and of the
# SEC-DED masks.
TB_IVL_CASES := short smoke

TESTS += tb_short_icarus
test-long: test-tb_smoke_icarus

$(foreach case,$(TB_IVL_CASES),test-tb_$(case)_icarus): test-tb_%_icarus: $(TB_IVL_DIR)/tb.vvp \
		$(TB_IVL_DIR)/tb_vpi.vpi $(BUILD)/model/%.stim
	@start=$$(date +%s); \
	$(TB_RUN) tb_$*_icarus $(VVP) -M $(TB_IVL_DIR) -m tb_vpi $(TB_IVL_DIR)/tb.vvp \
		+name=tb_$*_icarus +stim=$(BUILD)/model/$*.stim +exp=$(BUILD)/model/$*.exp; rc=$$?; \
	echo "tb: tb_$*_icarus ran for $$(( $$(date +%s) - start )) s"; exit $$rc

.PHONY: $(addprefix test-tb_,$(TB_CASES)) $(foreach case,$(TB_IVL_CASES),test-tb_$(case)_icarus) \
	test-tb_global_reset test-tb_global_reset_mid test-tb_global_reset_init \
	test-tb_upset

# Watchdog, local resets and safe mode

TB_WD_UNITS := cond link health coinc spike l1 l2 trigger cfg evt_out count
TB_WD_CASES := $(addprefix local_reset_,$(TB_WD_UNITS)) $(addprefix stuck_,$(TB_WD_UNITS)) \
	safe_mode evt_out_cut evt_out_first long_waits fault_log_full wd_period spike_settle_hit cond_reset_stuck

# The stuck-state hooks of the units are compiled in where their files exist. A case
# that needs a missing hook fails when it calls it.
TB_STUCK_DEFS := $(if $(wildcard $(TB_DIR)/tb_stuck_front.svh),+define+TB_STUCK_FRONT) \
	$(if $(wildcard $(TB_DIR)/tb_stuck_back.svh),+define+TB_STUCK_BACK) \
	$(if $(wildcard $(TB_DIR)/tb_stuck_cfg.svh),+define+TB_STUCK_CFG)
TB_VLT_FLAGS += $(strip $(TB_STUCK_DEFS))

TESTS += $(addprefix tb_,$(TB_WD_CASES))
PREBUILD += $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_WD_CASES)))

$(addprefix test-tb_,$(TB_WD_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

.PHONY: $(addprefix test-tb_,$(TB_WD_CASES))

# Commit and mask update timing, calibration triggers and physics corner cases
TB_COMMIT_CASES := storm_high busy_upsets commit_drain mask_mid_physics commit_with_mask commit_before_mask \
	safe_load calibration periodic_setup periodic_chatter message_timing flush_phases refused_commit \
	hm_window_commit

TESTS += $(addprefix tb_,$(TB_COMMIT_CASES))
PREBUILD += $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_COMMIT_CASES)))

$(addprefix test-tb_,$(TB_COMMIT_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

# About 1.4 million cycles, some 18 minutes, so it runs under test-long only
test-long: test-tb_acceptance_1k

test-tb_acceptance_1k: $(BUILD)/model/acceptance_1k.stim
	@$(call tb_run,tb_acceptance_1k,acceptance_1k,)

.PHONY: $(addprefix test-tb_,$(TB_COMMIT_CASES)) test-tb_acceptance_1k

# Single upsets into the hardened groups by name pattern, and the short form of upset_2M
TB_UPSET_CASES := upset_apb upset_weight_port upset_cfg_copy upset_sequencers upset_flags \
	upset_tower_delay upset_logs upset_health upset_100k upset_cfg_check upset_window upset_link_lock \
	upset_mismatch

TESTS += $(addprefix tb_,$(TB_UPSET_CASES))
PREBUILD += $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_UPSET_CASES)))

$(addprefix test-tb_,$(TB_UPSET_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

.PHONY: $(addprefix test-tb_,$(TB_UPSET_CASES))

# Single upsets into the persistent counters and neuron state, corrected-error counts and short lows
TB_STATE_UPSET_CASES := upset_link_counters upset_coinc_period upset_spike_drop upset_membranes \
	upset_neuron_datapath upset_tmr_mismatch upset_rate_write upset_log_walk upset_rate_ecc upset_rate_ecc_reset \
	upset_flight_ecc upset_ecc_count stuck_short_lows upset_count_beat upset_count_adjacent

TESTS += $(addprefix tb_,$(TB_STATE_UPSET_CASES))
PREBUILD += $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_STATE_UPSET_CASES)))

$(addprefix test-tb_,$(TB_STATE_UPSET_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

.PHONY: $(addprefix test-tb_,$(TB_STATE_UPSET_CASES))

# Single upsets of the plain registers behind the weight write-back, the host read-back and the message queue,
# and double flips that make a weight row uncorrectable
TB_PLAIN_UPSET_CASES := upset_weight_writeback upset_queue_ecc weights_uncorr_veto weights_uncorr_accept

TESTS += $(addprefix tb_,$(TB_PLAIN_UPSET_CASES))
PREBUILD += $(addprefix $(BUILD)/model/,$(addsuffix .stim,$(TB_PLAIN_UPSET_CASES)))

$(addprefix test-tb_,$(TB_PLAIN_UPSET_CASES)): test-tb_%: $(BUILD)/model/%.stim
	@$(call tb_run,tb_$*,$*,)

.PHONY: $(addprefix test-tb_,$(TB_PLAIN_UPSET_CASES))
