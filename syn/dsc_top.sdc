# =============================================================================
# dsc_top.sdc : core clock and port delays
# =============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
set clk_period 2500
set clk_uncertainty 50

create_clock -name clk -period $clk_period [get_ports clk]

# Ports are timed against a virtual copy of the clock, which the layout aligns
# with the tree's insertion delay, because the neighbouring units' registers
# sit on the same tree. Against the clock port itself every input would miss
# hold and every output would lose the insertion delay.
create_clock -name clk_ports -period $clk_period
set_clock_uncertainty $clk_uncertainty [get_clocks {clk clk_ports}]

# =============================================================================
# Port delays
# =============================================================================

# The neighbourhood spends 30% of the cycle outside the block on each side,
# and holds its signals for at least 5%
set port_max_delay [expr {0.30 * $clk_period}]
set port_min_delay [expr {0.05 * $clk_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max_delay -clock clk_ports $data_inputs
set_input_delay -min $port_min_delay -clock clk_ports $data_inputs
set_output_delay -max $port_max_delay -clock clk_ports [all_outputs]
set_output_delay -min $port_min_delay -clock clk_ports [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# =============================================================================
# Way enables
# =============================================================================

# A way's enable is the lookup's hit decode, which the power monitor only
# registers. The trace cache keeps the cycle but the monitor's 10%, and the
# monitor sees the enables that late.
set monitor_share [expr {0.10 * $clk_period}]
set way_enable_outputs [get_ports -quiet {event_if.way_enable*}]
set way_enable_inputs [get_ports -quiet {events.way_enable*}]

if {[llength $way_enable_outputs] > 0} {
  set_output_delay -max $monitor_share -clock clk_ports $way_enable_outputs
}
if {[llength $way_enable_inputs] > 0} {
  set_input_delay -max [expr {$clk_period - $clk_uncertainty - $monitor_share}] -clock clk_ports $way_enable_inputs
}
