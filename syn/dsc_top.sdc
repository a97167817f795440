# =============================================================================
# dsc_top.sdc : core clock and port delays
# =============================================================================

# Times in picoseconds, the unit of the ASAP7 libraries
set clk_period 2500

create_clock -name clk -period $clk_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# =============================================================================
# Port delays
# =============================================================================

# The neighbourhood spends 30% of the cycle outside the block on each side,
# and holds its signals for at least 5%
set port_max_delay [expr {0.30 * $clk_period}]
set port_min_delay [expr {0.05 * $clk_period}]

set data_inputs [all_inputs -no_clocks]

set_input_delay -max $port_max_delay -clock clk $data_inputs
set_input_delay -min $port_min_delay -clock clk $data_inputs
set_output_delay -max $port_max_delay -clock clk [all_outputs]
set_output_delay -min $port_min_delay -clock clk [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]
