// =============================================================================
// uncounted.vlt : no line or branch counters outside the shipped RTL
// =============================================================================

`verilator_config

// The report counts the shipped RTL alone, so line and branch counters in
// testbenches, checkers and cover modules only cost build and run time. Their
// cover properties and covergroups are still counted.
coverage_off -file "*dv/*"
coverage_off -file "*_chk.sv"
coverage_off -file "*_cover.sv"
