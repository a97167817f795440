# =============================================================================
# sva.mk : unit testbenches and their checkers under Poppy
# =============================================================================

POPPY ?= poppy
SVA_DIR := $(BUILD)/sva
SVA_SEEDS ?= 1 2

# Each run gives its top, its sources from the unit fragment, and plusargs
SVA_RUNS := dsc_sched sched_tb dsc_rob rob_tb dsc_ckpt dsc_rat dsc_free dsc_disp dsc_pm \
  dsc_replay dsc_tc dsc_tfill dsc_tsel rename_tb

sva_top_dsc_sched  := tb_dsc_sched
sva_src_dsc_sched   = $(dsc_sched_sources)

sva_top_sched_tb   := tb_sched
sva_src_sched_tb    = $(sched_tb_sources)
sva_args_sched_tb  := +test=random

sva_top_dsc_rob    := tb_dsc_rob
sva_src_dsc_rob     = $(dsc_rob_sources)

sva_top_rob_tb     := tb_rob
sva_src_rob_tb      = $(rob_tb_sources)
sva_args_rob_tb    := +test=random_predicted

sva_top_dsc_ckpt   := tb_dsc_ckpt
sva_src_dsc_ckpt    = $(dsc_ckpt_SOURCES)

sva_top_dsc_rat    := tb_dsc_rat
sva_src_dsc_rat     = $(dsc_rat_SOURCES)

sva_top_dsc_free   := tb_dsc_free
sva_src_dsc_free    = $(dsc_free_SOURCES)

sva_top_dsc_disp   := tb_dsc_disp
sva_src_dsc_disp    = $(dsc_disp_sources)

sva_top_dsc_pm     := tb_dsc_pm
sva_src_dsc_pm      = $(dsc_pm_sources)

sva_top_dsc_replay := tb_dsc_replay
sva_src_dsc_replay  = $(dsc_replay_sources)

sva_top_dsc_tc     := tb_dsc_tc
sva_src_dsc_tc      = $(dsc_tc_SOURCES)

sva_top_dsc_tfill  := tb_dsc_tfill
sva_src_dsc_tfill   = $(dsc_tfill_SOURCES)

sva_top_dsc_tsel   := tb_dsc_tsel
sva_src_dsc_tsel    = $(dsc_tsel_SOURCES)

sva_top_rename_tb  := tb_rename
sva_src_rename_tb   = $(rename_tb_sources)

.PHONY: sva
sva: $(foreach run,$(SVA_RUNS),$(foreach seed,$(SVA_SEEDS),$(SVA_DIR)/$(run).$(seed).sva))

# One folder a run, for the files that Poppy writes where it runs. Poppy exits
# 1 on $error or a failed assertion, and the bench prints PASS.
$(SVA_DIR)/%.sva: FORCE
	@mkdir -p $(SVA_DIR)/$*
	@run=$(basename $*); seed=$(subst .,,$(suffix $*)); start=$$(date +%s); \
	( cd $(SVA_DIR)/$* && $(POPPY) sim --top $(sva_top_$(basename $*)) --seed $$seed +seed=$$seed \
	  $(sva_args_$(basename $*)) $(addprefix $(CURDIR)/,$(filter-out %.vlt,$(sva_src_$(basename $*)))) ) \
	  > $(SVA_DIR)/$*.log 2>&1; status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^PASS" $(SVA_DIR)/$*.log; then \
	  printf 'PASS  sva %-12s seed %-3s %5d s\n' "$$run" "$$seed" "$$seconds"; \
	else tail -20 $(SVA_DIR)/$*.log; \
	  printf 'FAIL  sva %-12s seed %-3s exit %d  (%s)\n' "$$run" "$$seed" "$$status" "$(SVA_DIR)/$*.log"; exit 1; fi
