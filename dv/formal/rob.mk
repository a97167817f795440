# =============================================================================
# rob.mk : reorder buffer proof and its planted bug
# =============================================================================

FORMAL_RESULTS += $(FORMAL_DIR)/rob.result
FORMAL_PLANTED += $(FORMAL_DIR)/rob_planted.result

$(FORMAL_DIR)/rob.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/prove.sh dv/formal/rob.sby bmc $(FORMAL_DIR) $(FORMAL_TIMEOUT) \
	  "rob" > $@.out; status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi

$(FORMAL_DIR)/rob_planted.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/planted.sh dv/formal/planted_sched.tsv $(FORMAL_DIR)/planted $(FORMAL_TIMEOUT) \
	  rob > $@.out; status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi
