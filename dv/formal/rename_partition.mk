# =============================================================================
# rename_partition.mk : physical register partition proof
# =============================================================================

FORMAL_RESULTS += $(FORMAL_DIR)/rename_partition.result
FORMAL_PLANTED += $(FORMAL_DIR)/rename_planted.result
