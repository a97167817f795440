# =============================================================================
# corner_timing.tcl : routed slack at each corner
# =============================================================================

define_corners WC BC
foreach corner {WC BC} {
  foreach library $::env(${corner}_LIB_FILES) {
    read_liberty -corner $corner $library
  }
}

read_verilog $::env(FINAL_NETLIST)
link_design $::env(DESIGN_NAME)
read_sdc $::env(FINAL_SDC)
read_spef $::env(FINAL_SPEF)

foreach corner {WC BC} {
  set setup [sta::worst_slack_scene [sta::find_scene $corner] max]
  set hold [sta::worst_slack_scene [sta::find_scene $corner] min]
  puts "corner $corner setup [sta::format_time $setup 1]"
  puts "corner $corner hold [sta::format_time $hold 1]"
}
exit
