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
# no delay, as in synthesis.
set copy_nets [get_nets -quiet u_rst_sync.g_copy*.release_q]
if {$top_label eq "top" && [llength $copy_nets] == 0} {
  error "no reset copies of the synchronizer found in $option(top)"
}
foreach net $copy_nets {
  set_load -subtract_pin_load 0 $net
}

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
