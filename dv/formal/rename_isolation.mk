# =============================================================================
# rename_isolation.mk : thread isolation proof of rename
# =============================================================================

FORMAL_RESULTS += $(FORMAL_DIR)/rename_isolation.result
