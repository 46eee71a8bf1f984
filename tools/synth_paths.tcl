# ==============================================================================
# synth_paths.tcl : gatesyn synthesis with a routing margin and path reports
# ==============================================================================
# Arguments as run_synth_paths of synth.mk passes them
lassign $argv top params file_list units out libs dont_use sdc threads margin paths

# ------------------------------------------------------------------------------
# Libraries and rules
# ------------------------------------------------------------------------------
foreach lib $libs {
  read_liberty $lib
}
set_dont_use -quiet $dont_use
set_thread_count $threads
set_design_rules -same_polarity

# ------------------------------------------------------------------------------
# Sources
# ------------------------------------------------------------------------------
set sources {}
set list_file [open $file_list r]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
    continue
  }
  lappend sources $line
}
close $list_file

set read_args [list -top $top]
foreach param $params {
  lappend read_args -parameter $param
}
read_rtl {*}$read_args {*}$sources
foreach unit $units {
  set_keep_hierarchy $unit
}

# ------------------------------------------------------------------------------
# Constraints and routing margin
# ------------------------------------------------------------------------------
# gatesyn spends all spare time on area, so the margin is taken off the aim of
# the shortest clock. Slack in the reports still counts against the SDC.
read_sdc $sdc

set period 0
foreach clock [all_clocks] {
  set clock_period [get_property $clock period]
  if {$period == 0 || $clock_period < $period} {
    set period $clock_period
  }
}
if {$period <= $margin} {
  error "routing margin of $margin ps leaves nothing of the $period ps clock"
}
set_layout_estimate -figures [list aim [format %.5f [expr {double($period - $margin) / $period}]]]

# ------------------------------------------------------------------------------
# Build and reports
# ------------------------------------------------------------------------------
synthesize
write_netlist $out/netlist.v
report_cell_usage > $out/area.txt
report_results > $out/results.txt

# Paths come from report_estimate alone. report_checks times the written
# netlist with ideal clocks and about twice the wire load per sink that the
# router leaves, and put the MHT multipliers at (8, 8) 42 ps short where the
# routed merge of the same netlist has +162 ps.
report_estimate -path_count $paths > $out/estimate.txt
