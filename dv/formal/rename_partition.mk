# =============================================================================
# rename_partition.mk : physical register partition proof
# =============================================================================

FORMAL_PROOFS += rename_partition
