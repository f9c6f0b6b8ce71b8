# Top-level smoke case in the team's simulator (poppy), with the bound checkers,
# from a random two-state start. Included after dv/tb/tb.mk, whose variables it uses.

TESTS += tb_smoke_teamsim

TB_TEAM_DIR := $(BUILD)/tb/teamsim

$(TB_TEAM_DIR)/files.f: rtl/tk_top.f $(TB_MACROS) $(TB_CHECKERS)
	@mkdir -p $(TB_TEAM_DIR)
	@( echo "-Irtl"; echo "-I$(TB_DIR)"; sed -n 's,^\(rtl/.*\.v\)$$,\1,p' rtl/tk_top.f; \
		for f in $(TB_MACROS) $(TB_CHECKERS) $(TB_SRC); do echo $$f; done ) > $@

.PHONY: test-tb_smoke_teamsim
test-tb_smoke_teamsim: $(TB_TEAM_DIR)/files.f $(TB_SRC) $(TB_INC) $(TB_C) $(BUILD)/model/smoke.stim
	@$(TB_RUN) tb_smoke_teamsim $(POPPY_SIM) -f $(TB_TEAM_DIR)/files.f $(TB_C) --top tb \
		--seed $(TB_SEED) --two-state=random:$(TB_SEED) --two-state-module tk_top \
		+name=tb_smoke_teamsim +stim=$(BUILD)/model/smoke.stim +exp=$(BUILD)/model/smoke.exp
