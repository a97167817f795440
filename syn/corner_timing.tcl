# =============================================================================
# corner_timing.tcl : routed slack at each corner
# =============================================================================

set core_clock clk
set port_clock clk_ports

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

# tree_latency CORNER: earliest and latest rising clock at the registers
proc tree_latency {corner} {
  sta::redirect_string_begin
  report_clock_latency -clocks $::core_clock -scenes $corner -digits 4
  set text [sta::redirect_string_end]

  set edge ""
  foreach line [split $text "\n"] {
    if {[regexp {^(rise|fall) -> } $line -> edge]} {
      continue
    }
    if {$edge eq "rise" && [regexp {^\s*([0-9.]+)\s+([0-9.]+)\s+latency\s*$} $line -> early late]} {
      return [list $early $late]
    }
  }
  puts "corner $corner latency unparsed"
  exit 1
}

# Port clock at each corner
#
# The final constraints give the port clock one early and one late latency
# that span both corners, so the fast corner's output hold was captured at
# the slow tree's latency. The port clock stands for the neighbours'
# registers on the same tree, so each corner is timed with that corner's own
# earliest and latest insertion delay, at setup and hold alike. Launch at an
# input takes the latest, capture at an output the earliest for setup, and
# the other way round for hold. Port delays are left as the constraints set.
foreach corner {WC BC} {
  lassign [tree_latency $corner] early late
  set_clock_latency -source -early $early [get_clocks $port_clock]
  set_clock_latency -source -late $late [get_clocks $port_clock]
  puts "port clock $corner early $early late $late"

  set scene [sta::find_scene $corner]
  set setup [sta::worst_slack_scene $scene max]
  set hold [sta::worst_slack_scene $scene min]
  puts "corner $corner setup [sta::format_time $setup 1]"
  puts "corner $corner hold [sta::format_time $hold 1]"

  report_checks -path_delay max -scenes $corner -digits 1
  report_checks -path_delay min -scenes $corner -digits 1
}
exit
