// =============================================================================
// dsc_chk.f : bound checker modules
// =============================================================================

