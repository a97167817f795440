# =============================================================================
# formal.mk : proofs at the reduced configuration
# =============================================================================

# Each fragment beside this one appends its proofs to FORMAL_RESULTS, as
# result files under FORMAL_DIR, with the rules that make them
FORMAL_DIR := $(BUILD)/formal
FORMAL_TIMEOUT ?= 600
FORMAL_RESULTS :=

include $(filter-out dv/formal/formal.mk,$(sort $(wildcard dv/formal/*.mk)))

.PHONY: formal
formal: FORCE
	@rm -rf $(FORMAL_DIR)
	@mkdir -p $(FORMAL_DIR)
	@test -n "$(strip $(FORMAL_RESULTS))" || { echo "FAIL  formal: no proof is listed"; exit 1; }
	@$(MAKE) --no-print-directory -k $(FORMAL_RESULTS); status=$$?; \
	  passed=$$(grep -l '^PASS' $(FORMAL_RESULTS) 2> /dev/null | wc -l); \
	  echo "Proofs passed: $$passed of $(words $(FORMAL_RESULTS))"; exit $$status
