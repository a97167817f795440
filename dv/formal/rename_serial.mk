# =============================================================================
# rename_serial.mk : restore against serial rename proof
# =============================================================================

FORMAL_RESULTS += $(FORMAL_DIR)/rename_serial.result
