# =============================================================================
# sva.mk : unit testbenches and their checkers under Poppy
# =============================================================================

POPPY ?= poppy
SVA_DIR := $(BUILD)/sva
SVA_SEED ?= 1

# Each run gives its top, its sources from the unit fragment, and plusargs
SVA_RUNS := dsc_sched sched_tb dsc_rob rob_tb

sva_top_dsc_sched  := tb_dsc_sched
sva_src_dsc_sched   = $(filter-out %.vlt,$(dsc_sched_sources))
sva_args_dsc_sched := +seed=$(SVA_SEED)

sva_top_sched_tb   := tb_sched
sva_src_sched_tb    = $(filter-out %.vlt,$(sched_tb_sources))
sva_args_sched_tb  := +seed=$(SVA_SEED) +test=random

sva_top_dsc_rob    := tb_dsc_rob
sva_src_dsc_rob     = $(filter-out %.vlt,$(dsc_rob_sources))
sva_args_dsc_rob   := +seed=$(SVA_SEED)

sva_top_rob_tb     := tb_rob
sva_src_rob_tb      = $(filter-out %.vlt,$(rob_tb_sources))
sva_args_rob_tb    := +seed=$(SVA_SEED) +test=random_predicted

.PHONY: sva
sva: $(addprefix $(SVA_DIR)/,$(addsuffix .sva,$(SVA_RUNS)))

# Poppy exits 1 on $error or a failed assertion, and the bench prints PASS
$(SVA_DIR)/%.sva: FORCE
	@mkdir -p $(SVA_DIR)
	@start=$$(date +%s); \
	$(POPPY) sim --top $(sva_top_$*) --seed $(SVA_SEED) $(sva_args_$*) $(sva_src_$*) \
	  > $(SVA_DIR)/$*.log 2>&1; status=$$?; seconds=$$(( $$(date +%s) - start )); \
	if [ $$status -eq 0 ] && grep -q "^PASS" $(SVA_DIR)/$*.log; then \
	  printf 'PASS  sva %-12s %5d s\n' "$*" "$$seconds"; \
	else tail -20 $(SVA_DIR)/$*.log; printf 'FAIL  sva %-12s exit %d  (%s)\n' "$*" "$$status" "$(SVA_DIR)/$*.log"; exit 1; fi
