# =============================================================================
# synth.tcl : full-size synthesis and timing on ASAP7
# =============================================================================

# Inputs come from the environment, set by tools.mk
set top       $::env(SYNTH_TOP)
set out_dir   $::env(SYNTH_OUT)
set sdc       $::env(SYNTH_SDC)

# Liberty: standard cells first, since the first file sets the time unit
foreach lib $::env(SYNTH_LIBS) {
  read_liberty $lib
}
set_dont_use $::env(SYNTH_DONT_USE)

set options [list -top $top -ignore_assertions]
foreach define $::env(SYNTH_DEFINES) {
  lappend options -define $define
}
set_design_rules -same_polarity -no_loops
read_rtl {*}$options {*}$::env(SYNTH_FILES)
link_design $top

read_sdc -read_dir [file dirname $sdc] $sdc

# Optimization aims at 92% of the period, leaving the rest for the wires,
# buffers and clock tree of layout. The reports below still time every path
# at the full period with its uncertainty.
set_layout_estimate -figures {aim 0.92}
set_thread_count $::env(SYNTH_THREADS)

synthesize -effort medium
write_netlist $out_dir/$top.v

# Reports
report_design_area
report_cell_usage
report_memories
report_results
report_wns
report_tns
report_estimate -path_count 4
report_checks -path_count 20 -digits 1

# Paths between registers, and from the scheduler banks' payload, which the
# input and output delays of a unit alone can hide behind port paths
report_checks -path_count 10 -from [all_registers -clock_pins] -to [all_registers -data_pins] -digits 1
if {![catch {get_pins -hierarchical *payload_q*/CLK} payload] && [llength $payload] > 0} {
  report_checks -path_count 10 -from $payload -digits 1
}

# Paths from the inputs into registers, which the paths between ports can hide
report_checks -path_count 10 -from [all_inputs -no_clocks] -to [all_registers -data_pins] -digits 1

# Paths from the resets, which reach the outputs and stage fires that they
# gate as well as every register
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  report_checks -path_count 10 -from $reset_ports -digits 1
}

# Paths into the select loop's operand state, the dispatch ready table and the
# banks' places of the bundle in R3, which other groups can crowd out of the
# worst paths
foreach {pattern} {*u_operand.*/D *u_ready.*/D *u_slot.given_q*/D} {
  if {![catch {get_pins -hierarchical $pattern} ends] && [llength $ends] > 0} {
    report_checks -path_count 10 -to $ends -digits 1
  }
}

# Paths from the load outcome, which arrives with the full input delay and
# feeds the cancel of the next cycle in every bank operand
foreach {pattern} {*ld_resp* *outcome_cancel* *outcome_miss*} {
  if {![catch {get_ports $pattern} starts] && [llength $starts] > 0} {
    report_checks -path_count 10 -from $starts -digits 1
  }
}

# Every endpoint that misses, one line each
report_checks -group_count 5000 -slack_max 0 -format end -digits 1
