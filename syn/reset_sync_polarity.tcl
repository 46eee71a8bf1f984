# ==============================================================================
# reset_sync_polarity.tcl : synchronizer flops that store their RTL value
# ==============================================================================

# The library's only flop with a clear holds the complement of its data pin,
# so synthesis leaves each synchronizer flop holding the inverse of its RTL
# register. The equivalence checker pairs a register that drives clears only
# with an RTL register of the same held value, and stops on the second flop.
# Each synchronizer flop is therefore rebuilt here to hold its RTL value: an
# inverter at the data pin, one at the output, and the set and clear pins
# trade nets. The output is unchanged except with both pins low, so one of
# them must be tied high.
set block    [ord::get_db_block]
set inverter [[ord::get_db] findMaster INVx1_ASAP7_75t_R]

# Synchronizer flops per design
set block_tops {pjt_top pjt_bdt_top pjt_pf_top}
set expected   [expr {[lsearch -exact $block_tops $::env(DESIGN_NAME)] >= 0 ? 2 : 0}]

# Whether a tie-high cell drives the net
proc tied_high {net} {
  foreach pin [$net getITerms] {
    if {[$pin isOutputSignal] && [string match "TIEHI*" [[[$pin getInst] getMaster] getName]]} {
      return 1
    }
  }
  return 0
}

# Inverter before an input pin or after an output pin
proc insert_inverter {block master pin name direction} {
  set old_net [$pin getNet]
  set new_net [odb::dbNet_create $block "${name}_net"]
  set cell    [odb::dbInst_create $block $master $name]
  $pin disconnect
  $pin connect $new_net
  if {$direction eq "input"} {
    [$cell findITerm A] connect $old_net
    [$cell findITerm Y] connect $new_net
  } else {
    [$cell findITerm A] connect $new_net
    [$cell findITerm Y] connect $old_net
  }
}

set rebuilt 0
foreach flop [$block getInsts] {
  set name [$flop getName]
  if {![string match "u_reset_sync.*" $name] || ![[$flop getMaster] isSequential]} {
    continue
  }

  set pins {}
  foreach pin_name {D QN RESETN SETN} {
    set pin [$flop findITerm $pin_name]
    if {$pin eq "NULL" || [$pin getNet] eq "NULL"} {
      error "synchronizer flop $name has no connected pin $pin_name"
    }
    dict set pins $pin_name $pin
  }

  # Data and output
  insert_inverter $block $inverter [dict get $pins D]  "${name}_data_inverter"   input
  insert_inverter $block $inverter [dict get $pins QN] "${name}_output_inverter" output

  # Set and clear
  set clear_net  [[dict get $pins RESETN] getNet]
  set preset_net [[dict get $pins SETN] getNet]
  if {[tied_high $clear_net] + [tied_high $preset_net] != 1} {
    error "synchronizer flop $name has not exactly one of RESETN and SETN tied high"
  }
  [dict get $pins RESETN] disconnect
  [dict get $pins SETN] disconnect
  [dict get $pins RESETN] connect $preset_net
  [dict get $pins SETN] connect $clear_net
  incr rebuilt
}
puts "synchronizer flops rebuilt to hold their RTL value: $rebuilt"
if {$rebuilt != $expected} {
  error "$rebuilt synchronizer flops rebuilt in $::env(DESIGN_NAME), not $expected"
}
