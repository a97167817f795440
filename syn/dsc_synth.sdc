# =============================================================================
# dsc_synth.sdc : constraints before placement
# =============================================================================

source [file join [file dirname [info script]] dsc_top.sdc]

# Resets are left untimed until placement, because their trees are only
# buffered by the layout and an unbuffered net would be sized for nothing
set reset_ports [get_ports -quiet {rst_n presetn}]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
