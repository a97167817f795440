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

# =============================================================================
# Constraints and parasitics behind the figures
# =============================================================================

# Every data port must carry a minimum and a maximum delay. The final
# constraints give each port bit its own lines, so the ports are matched
# against them by name.
set given [dict create]
set sdc_file [open $::env(FINAL_SDC)]
while {[gets $sdc_file line] >= 0} {
  if {[regexp {^set_(input|output)_delay .*-(min|max) .*\[get_ports \{([^\}]*)\}\]} $line -> kind bound names]
      || [regexp {^set_(input|output)_delay .*-(min|max) .*\[get_ports ([^\s\{\}]+)\]} $line -> kind bound names]} {
    foreach name $names {
      dict set given $kind,$bound,$name 1
    }
  }
}
close $sdc_file

set undelayed 0
foreach {kind ports} [list input [all_inputs -no_clocks] output [all_outputs]] {
  foreach port $ports {
    foreach bound {min max} {
      if {![dict exists $given $kind,$bound,[get_full_name $port]]} {
        incr undelayed
        if {$undelayed <= 10} {
          puts "no $bound delay on $kind [get_full_name $port]"
        }
      }
    }
  }
}
puts "check undelayed $undelayed"

# Unconstrained endpoints, unclocked registers and loops, each a warning
sta::redirect_string_begin
check_setup -verbose -unconstrained_endpoints -no_clock -loops
set text [sta::redirect_string_end]
puts -nonewline $text
puts "check constraint_warnings [regexp -all -line {^Warning} $text]"

# Drivers without extracted parasitics, in full or in part. A driver whose net
# has no load, such as an adder's unused carry, has no wire to extract.
sta::redirect_string_begin
report_parasitic_annotation -report_unannotated
set text [sta::redirect_string_end]
set unannotated 0
set section ""
foreach line [split $text "\n"] {
  if {[regexp {^Found \d+ (partially )?unannotated drivers} $line -> partial]} {
    set section [expr {$partial eq "" ? "none" : "part"}]
    continue
  }
  if {![regexp {^\s+(\S+)$} $line -> name]} {
    continue
  }
  set pins [get_pins -quiet $name]
  if {[llength $pins] > 0} {
    set net [get_nets -quiet -of_objects $pins]
  } else {
    set net [get_nets -quiet $name]
  }
  if {[catch {llength [get_pins -quiet -of_objects $net -filter "direction == input"]} loads]
      || [catch {llength [get_ports -quiet -of_objects $net -filter "direction == output"]} outputs]} {
    set loads 1
    set outputs 0
  }
  if {$section eq "part" || $loads + $outputs > 0} {
    incr unannotated
    if {$unannotated <= 10} {
      puts "no parasitics on $name"
    }
  }
}
if {$section eq ""} {
  set unannotated unparsed
}
puts "check unannotated $unannotated"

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
