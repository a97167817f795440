// =============================================================================
// tb_coverage.vlt : no coverage counters in testbench code
// =============================================================================

`verilator_config

// The report counts the shipped RTL alone, and the counters of the models
// only cost build and run time
coverage_off -file "*dv/unit/*"
