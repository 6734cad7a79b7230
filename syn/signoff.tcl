# Sign-off figures of the routed block, one name and value a line

set block [ord::get_db_block]
set out [open $::env(REPORTS_DIR)/signoff.txt w]
puts $out "block $::env(DESIGN_NICKNAME)"
if {[info exists ::env(APY_PARASITICS)]} {
  puts $out "parasitics $::env(APY_PARASITICS)"
} else {
  puts $out "parasitics extracted"
}

# Cells, without fill, taps and macros
set cells 0
set macros 0
foreach inst [$block getInsts] {
  set type [[$inst getMaster] getType]
  if {$type eq "BLOCK"} {
    incr macros
  } elseif {$type ni {CORE_SPACER CORE_WELLTAP CORE_ANTENNACELL} && ![string match ENDCAP* $type]} {
    incr cells
  }
}
puts $out "cells $cells"
puts $out "macros $macros"

# Signal nets with two or more pins and no wire
set unrouted 0
foreach net [$block getNets] {
  if {[$net getSigType] in {POWER GROUND} || [$net isSpecial]} {
    continue
  }
  set pins [expr {[$net getITermCount] + [$net getBTermCount]}]
  if {$pins >= 2 && [$net getWire] eq "NULL"} {
    incr unrouted
  }
}
puts $out "unrouted $unrouted"

# Router violations, as listed in its report
set report [open $::env(REPORTS_DIR)/5_route_drc.rpt]
set drc [regexp -all -line {^\s*violation type:} [read $report]]
close $report
puts $out "drc $drc"

# Reset pins that carry a recovery or removal check
# Set and clear pins that a tie cell holds off have nothing to time.
set reset_pins 0
set timed 0
foreach pin [all_registers -async_pins] {
  set tied 0
  foreach driver [get_pins -quiet -of_objects [get_nets -of_objects $pin] -filter "direction == output"] {
    if {[string match TIE* [get_property [get_cells -of_objects $driver] ref_name]]} {
      set tied 1
    }
  }
  if {$tied} {
    continue
  }
  incr reset_pins
  if {abs([get_property $pin slack_max]) < 1e20} {
    incr timed
  }
}
puts $out "reset_pins $reset_pins"
puts $out "reset_pins_timed $timed"

# Worst slack by corner, in ps
foreach corner $::env(CORNERS) {
  foreach {check kind} {setup max hold min} {
    puts $out "${check}_$corner [format %.1f [worst_slack -$kind -corner $corner]]"
  }
}

# Paths behind the worst slacks, for the reader
foreach corner $::env(CORNERS) {
  report_checks -path_delay max -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_setup_$corner.rpt
  report_checks -path_delay min -corner $corner -format full_clock_expanded \
    > $::env(REPORTS_DIR)/signoff_hold_$corner.rpt
}
close $out
