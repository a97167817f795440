# =============================================================================
# rename_isolation.mk : thread isolation proof of rename
# =============================================================================

FORMAL_PROOFS += rename_isolation
