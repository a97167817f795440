// =============================================================================
// dsc_chk.f : bound checker modules
// =============================================================================

rob/dsc_rob_chk.sv
pm/dsc_pm_chk.sv
