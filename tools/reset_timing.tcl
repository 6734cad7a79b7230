# Reset recovery and removal of a synthesized netlist, by unit, in laypnr
# gatesyn times no hold, so removal is timed here on its netlist.

foreach name {SYNTH_TOP SYNTH_OUT SYNTH_SDC SYNTH_RESET_HOOK ASAP7_PLATFORM} {
  if {![info exists ::env($name)] || $::env($name) eq ""} {
    error "$name is not set"
  }
}
array set option [list top $::env(SYNTH_TOP) platform $::env(ASAP7_PLATFORM)]
set out $::env(SYNTH_OUT)

source [file join [file dirname [info script]] synth_common.tcl]
foreach library $library_files {
  read_liberty $library
}
read_verilog $out/netlist.v
link_design $option(top)
read_sdc $::env(SYNTH_SDC)
source $::env(SYNTH_RESET_HOOK)

# Ideal reset copies
# laypnr passes over set_ideal_network, so each copy's net gets a load of
# nothing in place of its pins. Its driver then sees no load and the net has
# no delay, as in synthesis. Synthesis can put inverters or buffers between a
# copy and its unit's reset pins, and the ideal network runs through them, so
# the nets behind them are taken too.
set copy_nets [get_nets -quiet u_rst_sync.g_copy*.release_q]
if {$top_label eq "top" && [llength $copy_nets] == 0} {
  error "no reset copies of the synchronizer found in $option(top)"
}
set ideal_nets {}
set frontier $copy_nets
while {[llength $frontier] > 0} {
  set next {}
  foreach net $frontier {
    lappend ideal_nets $net
    foreach pin [get_pins -quiet -of_objects $net -filter "direction==input"] {
      set instance [get_cells -of_objects $pin]
      set cell [get_lib_cells -quiet -of_objects $instance]
      if {$cell eq ""} {
        continue
      }
      if {[get_property $cell is_buffer] || [get_property $cell is_inverter]} {
        foreach output [get_pins -of_objects $instance -filter "direction==output"] {
          lappend next [get_nets -of_objects $output]
        }
      }
    }
  }
  set frontier $next
}
foreach net $ideal_nets {
  set_load -subtract_pin_load 0 $net
}
puts "ideal reset nets: [llength $ideal_nets] from [llength $copy_nets] copies"

reset_registers slack_max
foreach unit $unit_order {
  set recovery_count($unit) $reset_count($unit)
  set recovery($unit) $reset_worst($unit)
}
set recovery_untimed $reset_untimed
reset_registers slack_min

# Unit table, with the worst removal endpoint
set table [open $out/reset.txt w]
puts $table [format "%-10s %8s %11s %10s  %s" unit resets recovery_ps removal_ps endpoint]
foreach unit $unit_order {
  if {$reset_count($unit) == 0 && $recovery_count($unit) == 0} {
    continue
  }
  if {$reset_count($unit) != $recovery_count($unit)} {
    error "unit $unit: $recovery_count($unit) reset registers timed for recovery, $reset_count($unit) for removal"
  }
  puts $table [format "%-10s %8d %11.1f %10.1f  %s" $unit $reset_count($unit) $recovery($unit) \
    $reset_worst($unit) [get_full_name $reset_pin($unit)]]
}
puts $table [format "%-10s %8d" synchronizer $reset_synchronizer]
close $table

set removal_pins [reset_worst_pins]
if {[llength $removal_pins] > 0} {
  report_checks -path_delay min -to $removal_pins -group_path_count [llength $removal_pins] \
    > $out/removal.txt
}

set untimed [lsort -unique [concat $recovery_untimed $reset_untimed]]
if {[llength $untimed] > 0} {
  error "[llength $untimed] reset registers are not timed here: [lrange $untimed 0 9]"
}
