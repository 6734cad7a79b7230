# M5 blockage over the register files' pin columns
#
# The register file's signal pins are 24 nm squares on M4, and its own M4
# supply rails start 24 nm inside them. A via dropped onto such a pin from M5
# has a wider M4 enclosure than the pin, and the router then pads it for
# minimum area into the rails. We block M5 over the pin column so that every
# pin is reached by an M4 wire from outside the macro.

set block [ord::get_db_block]
set m5 [[ord::get_db_tech] findLayer M5]
set margin [expr {round(0.048 * [$block getDbUnitsPerMicron])}]
set count 0

foreach inst [$block getInsts] {
  if {![string match fakeregfile_* [[$inst getMaster] getName]]} {
    continue
  }

  # Pin column of the connected signal and clock pins
  set box ""
  foreach iterm [$inst getITerms] {
    if {[$iterm getSigType] ni {SIGNAL CLOCK} || [$iterm getNet] eq "NULL"} {
      continue
    }
    set pin [$iterm getBBox]
    set edges [list [$pin xMin] [$pin yMin] [$pin xMax] [$pin yMax]]
    if {$box eq ""} {
      set box $edges
    } else {
      lassign $box x0 y0 x1 y1
      set box [list [expr {min($x0, [lindex $edges 0])}] [expr {min($y0, [lindex $edges 1])}] \
                 [expr {max($x1, [lindex $edges 2])}] [expr {max($y1, [lindex $edges 3])}]]
    }
  }
  if {$box eq ""} {
    continue
  }
  lassign $box x0 y0 x1 y1
  odb::dbObstruction_create $block $m5 [expr {$x0 - $margin}] [expr {$y0 - $margin}] \
    [expr {$x1 + $margin}] [expr {$y1 + $margin}]
  incr count
}

puts "pin access: M5 blocked over the pins of $count macros"
