# =============================================================================
# rob.mk : reorder buffer proof
# =============================================================================

# The planted bug of this proof (rob-commit-order) runs with
# "dv/formal/planted.sh dv/formal/planted_sched.tsv DIR LIMIT rob" and joins
# make formal once the proof itself passes
FORMAL_RESULTS += $(FORMAL_DIR)/rob.result

$(FORMAL_DIR)/rob.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/prove.sh dv/formal/rob.sby bmc $(FORMAL_DIR) $(FORMAL_TIMEOUT) \
	  "rob" > $@.out; status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi
