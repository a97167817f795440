# =============================================================================
# formal_sim.mk : rename proof checkers in Poppy
# =============================================================================

# The unit testbenches of dsc_rat, dsc_free and dsc_ckpt carry the concurrent
# form of every rename proof property. Poppy runs each one on the seeds below,
# from the file lists of its unit.mk, and exits 1 on a failed assertion.
POPPY ?= poppy
POPPY_UNITS := dsc_rat dsc_free dsc_ckpt
POPPY_SEEDS ?= 1 2

formal-sim: $(addprefix poppy-,$(POPPY_UNITS))

poppy-%: FORCE
	@mkdir -p $(BUILD)/poppy/$*
	@set -e; for seed in $(POPPY_SEEDS); do \
	  if (cd $(BUILD)/poppy/$* && $(POPPY) sim $(addprefix $(CURDIR)/,$($*_SOURCES)) \
	      --top tb_$* --seed $$seed +seed=$$seed) > $(BUILD)/poppy/$*/seed$$seed.log 2>&1; then \
	    echo "PASS  poppy $* seed $$seed"; \
	  else \
	    grep -m 5 -E 'ERROR|FAIL|FATAL' $(BUILD)/poppy/$*/seed$$seed.log; \
	    echo "FAIL  poppy $* seed $$seed"; exit 1; \
	  fi; \
	done
