# ==============================================================================
# pjt_top.sdc : 560 MHz clock and port delays
# ==============================================================================

# ------------------------------------------------------------------------------
# Clock (ASAP7 libraries work in picoseconds)
# ------------------------------------------------------------------------------
set clock_period 1785.714
create_clock -name clk -period $clock_period [get_ports clk]
set_clock_uncertainty 50 [get_clocks clk]

# ------------------------------------------------------------------------------
# Port delays
# ------------------------------------------------------------------------------
# An output holds 50 ps past the edge, 100 ps with the uncertainty, which is
# the earliest input change that the units assume.
set input_max  [expr {0.2 * $clock_period}]
set input_min  100
set output_max [expr {0.2 * $clock_period}]
set output_min -50

set inputs [all_inputs -no_clocks]
set_input_delay  -max $input_max  -clock clk $inputs
set_input_delay  -min $input_min  -clock clk $inputs
set_output_delay -max $output_max -clock clk [all_outputs]
set_output_delay -min $output_min -clock clk [all_outputs]

# ------------------------------------------------------------------------------
# Reset
# ------------------------------------------------------------------------------
# Reset pins are not timed until the reset tree is buffered, because the
# unbuffered tree gives meaningless recovery figures. The layout takes this
# exception back at clock tree synthesis.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  set_false_path -from $reset_port
}
