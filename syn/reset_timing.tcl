# ==============================================================================
# reset_timing.tcl : reset recovery and removal from the clock tree on
# ==============================================================================

# The reset tree is buffered by now, so the exception that kept reset pins
# untimed before placement is taken back and recovery and removal are timed.
# On the block rst_n feeds only the synchronizer, whose release is taken
# through two flops, so its false path stays.
set reset_port [get_ports -quiet rst_n]
if {[current_design] ne "pjt_top" && [llength $reset_port] > 0} {
  unset_path_exceptions -from $reset_port
}
