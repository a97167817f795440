# =============================================================================
# sched.mk : scheduler bank proof and its planted bugs
# =============================================================================

FORMAL_RESULTS += $(FORMAL_DIR)/sched_bank.result
FORMAL_PLANTED += $(FORMAL_DIR)/sched_planted.result

$(FORMAL_DIR)/sched_bank.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/prove.sh dv/formal/sched_bank.sby prove $(FORMAL_DIR) $(FORMAL_TIMEOUT) \
	  "sched bank" > $@.out; status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi

$(FORMAL_DIR)/sched_planted.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/planted.sh dv/formal/planted_sched.tsv $(FORMAL_DIR)/planted $(FORMAL_TIMEOUT) \
	  "sched bank" > $@.out; status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi
