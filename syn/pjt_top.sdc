# ==============================================================================
# pjt_top.sdc : 560 MHz clock and port delays
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock (ASAP7 libraries work in picoseconds)
# ------------------------------------------------------------------------------
set clock_period 1786
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------
set data_inputs [get_ports {link_valid* link_data* orbit_marker apb_p*}]
set_input_delay  -max [expr {0.2 * $clock_period}] -clock clk $data_inputs
set_input_delay  -min 0                           -clock clk $data_inputs
set_output_delay -max [expr {0.2 * $clock_period}] -clock clk [all_outputs]
set_output_delay -min 0                           -clock clk [all_outputs]

# The reset is asynchronous and released through the synchronizer wrapper, so
# its tree is not timed before placement.
set_false_path -from [get_ports rst_n]
