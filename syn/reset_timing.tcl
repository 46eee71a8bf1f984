# ==============================================================================
# reset_timing.tcl : reset recovery and removal from the clock tree on
# ==============================================================================

# The reset tree is buffered by now, so the exception that kept reset pins
# untimed before placement is taken back and recovery and removal are timed,
# in the units and at the synchronizer of each block alike.
set reset_port [get_ports -quiet rst_n]
if {[llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
