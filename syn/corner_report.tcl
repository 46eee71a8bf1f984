# ==============================================================================
# corner_report.tcl : slack per corner and unrouted nets
# ==============================================================================
set corner_report $::env(REPORTS_DIR)/6_corners.rpt
set channel [open $corner_report w]
close $channel

# Worst slack and path per corner
foreach corner $::env(CORNERS) {
  foreach delay {max min} {
    set channel [open $corner_report a]
    puts $channel "section corner $corner $delay"
    close $channel
    report_checks -path_delay $delay -scenes $corner -group_path_count 1 \
      -format full -digits 1 >> $corner_report
  }
}

# Signal nets with two or more pins and no wire
set unrouted 0
set routed 0
foreach net [[ord::get_db_block] getNets] {
  if {[$net getSigType] in {POWER GROUND}} {
    continue
  }
  if {[llength [$net getITerms]] + [llength [$net getBTerms]] < 2} {
    continue
  }
  if {[$net getWire] eq "NULL"} {
    incr unrouted
  } else {
    incr routed
  }
}

set channel [open $corner_report a]
puts $channel "section nets"
puts $channel "routed nets $routed"
puts $channel "unrouted nets $unrouted"
close $channel
