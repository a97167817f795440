# =============================================================================
# pnr_platform.tcl : platform hook of the layout flow
# =============================================================================

# Platform's own settings
set platform_hook $::env(PLATFORM_DIR)/liberty_suppressions.tcl
if {[file exists $platform_hook]} {
  source $platform_hook
}

# Hold buffer cap
#
# The flow's timing repair has no variable for the share of cells that hold
# repair may add as buffers (20% by default). A unit that sets
# HOLD_BUFFER_PERCENT gets that cap on every repair of the flow. A cap given
# explicitly stops the flow when it is reached, so the repair is told to warn
# there, as it does at the default cap.
if {[info exists ::env(HOLD_BUFFER_PERCENT)] && [info procs repair_timing_stock_helper] eq ""} {
  rename repair_timing_helper repair_timing_stock_helper
  proc repair_timing_helper {args} {
    repair_timing_stock_helper -max_buffer_percent $::env(HOLD_BUFFER_PERCENT) \
      -warn_on_max_buffer_count {*}$args
  }
}
