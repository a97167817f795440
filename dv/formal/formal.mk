# =============================================================================
# formal.mk : proofs at the reduced configuration
# =============================================================================

# Each fragment beside this one appends its proofs to FORMAL_RESULTS and its
# planted bugs to FORMAL_PLANTED, as result files under FORMAL_DIR, with the
# rules that make them. Planted bugs run in formal-planted, never in formal.
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 1800
FORMAL_JOBS ?= 2
FORMAL_RESULTS :=
FORMAL_PLANTED :=

include $(filter-out dv/formal/formal.mk,$(sort $(wildcard dv/formal/*.mk)))

# $(call formal_run,RESULTS): make each result, then count the passes
define formal_run
@test -n "$(strip $(1))" || { echo "FAIL  formal: no proof is listed"; exit 1; }
@rm -f $(1)
@$(MAKE) --no-print-directory -k -j $(FORMAL_JOBS) $(1); status=$$?; \
  passed=$$(grep -l '^PASS' $(1) 2> /dev/null | wc -l); \
  echo "Passed: $$passed of $(words $(1))"; exit $$status
endef

formal: FORCE
	@mkdir -p $(FORMAL_DIR)
	$(call formal_run,$(FORMAL_RESULTS))

formal-planted: FORCE
	@mkdir -p $(FORMAL_DIR)
	$(call formal_run,$(FORMAL_PLANTED))

# Rename proofs, one job file each
$(FORMAL_DIR)/rename_%.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/run_proof.sh dv/formal/rename_$*.sby $(FORMAL_DIR) $(FORMAL_TIMEOUT) > $@.out; \
	  status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi

$(FORMAL_DIR)/rename_planted.result: FORCE
	@mkdir -p $(@D)
	@dv/formal/run_planted.sh dv/formal/planted.tsv $(FORMAL_DIR)/planted_rename $(FORMAL_TIMEOUT) > $@.out; \
	  status=$$?; cat $@.out; \
	  if [ $$status -eq 0 ]; then echo PASS > $@; else echo FAIL > $@; exit 1; fi
