# Synthesis and per-unit timing of one block at the ASAP7 slow corner

# Options, as names and values after the script
array set option {
  top      apy_top
  params   {}
  platform {}
  sdc      syn/apy.sdc
  reset    syn/time_reset.tcl
  files    rtl/apy.f
  out      build/synth
  threads  8
}
if {[llength $argv] % 2} {
  error "options come as pairs of name and value"
}
foreach {name value} $argv {
  if {![info exists option($name)]} {
    error "unknown option $name"
  }
  set option($name) $value
}
if {$option(platform) eq ""} {
  error "the ASAP7 platform folder is not given"
}

# Unit modules below each module that holds any
array set units_below {
  apy_top  {apy_core apy_noc apy_keymem apy_dma apy_dispatch apy_host_regs}
  apy_core {apy_exec apy_seq apy_spad apy_twiddle apy_mover apy_keyport apy_lane}
  apy_rns_top {
    apy_rns_ctrl apy_rns_dma apy_rns_mac apy_rns_table apy_rns_tile apy_rns_keyfifo apy_rns_obuf
    apy_host_regs
  }
  apy_msk_top  {apy_msk_ctrl apy_msk_core apy_msk_mask apy_msk_dma apy_host_regs}
  apy_msk_core {apy_seq apy_exec apy_spad apy_twiddle apy_mover apy_msk_lane}
  apy_msk_lane {apy_lane apy_msk_cross}
  apy_msk_mask {apy_msk_seed apy_msk_trivium apy_msk_reduce}
  apy_msk_dma  {apy_msk_dma_rd apy_msk_dma_wr}
}
source [file join [file dirname [info script]] synth_common.tcl]
foreach library $library_files {
  read_liberty $library
}
read_lef -tech $option(platform)/lef/asap7_tech_1x_201209.lef
read_lef -library $option(platform)/lef/asap7sc7p5t_28_R_1x_220121a.lef

# The same cells that the layout flow bars
set_dont_use {*x1p*_ASAP7* *xp*_ASAP7* SDF* ICG*}

# Sources
set sources {}
set list_file [open $option(files)]
foreach line [split [read $list_file] "\n"] {
  set line [string trim $line]
  if {$line ne "" && ![string match "#*" $line]} {
    lappend sources $line
  }
}
close $list_file

set parameter_words {}
foreach {name value} $option(params) {
  lappend parameter_words -parameter $name=$value
}
read_rtl -top $option(top) -define APY_ASAP7_MACROS {*}$parameter_words $sources

proc modules_below {module} {
  global units_below
  set found {}
  if {[info exists units_below($module)]} {
    foreach child $units_below($module) {
      lappend found $child {*}[modules_below $child]
    }
  }
  return $found
}
set kept [lsort -unique [modules_below $option(top)]]
if {[llength $kept] > 0} {
  set_keep_hierarchy -ports {*}$kept
}

# Fan-out trees stay in the netlist, so that its timing holds them
set_layout_estimate -figures {hand_over 0}
set_thread_count $option(threads)

read_sdc $option(sdc)
synthesize

# The constraints leave reset pins untimed while synthesis runs, as in layout
# until placement, and the reset hook takes that back for the reports
source $option(reset)

file mkdir $option(out)/paths
write_netlist $option(out)/netlist.v
report_results > $option(out)/results.txt
report_cell_usage > $option(out)/cells.txt
report_estimate -path_count 4 > $option(out)/estimate.txt
report_memories > $option(out)/memories.txt

foreach unit $unit_order {
  set worst($unit) 1e30
  set worst_pin($unit) {}
  set failing($unit) 0
  set negative($unit) 0.0
  set cells($unit) 0
}

# Worst setup slack by unit, over register and macro data pins and outputs
set endpoints [all_registers -data_pins]
foreach macro [get_cells -filter {is_macro == true}] {
  foreach pin [get_pins -of_objects $macro -filter {direction == input}] {
    lappend endpoints $pin
  }
}
foreach port [all_outputs] {
  lappend endpoints $port
}
foreach endpoint $endpoints {
  set slack [get_property $endpoint slack_max]
  if {$slack >= 1e29} {
    continue
  }
  set unit [unit_of [get_full_name $endpoint]]
  if {$slack < $worst($unit)} {
    set worst($unit) $slack
    set worst_pin($unit) $endpoint
  }
  if {$slack < 0} {
    incr failing($unit)
    set negative($unit) [expr {$negative($unit) + $slack}]
  }
}

# Worst recovery slack by unit, over every reset pin
# The nets of the synchronizer's copies are ideal, as the constraints set, so
# a top without them was not timed as meant.
reset_registers slack_max
if {$top_label eq "top" && [llength [get_nets -quiet u_rst_sync.g_copy*.release_q]] == 0} {
  error "no reset copies of the synchronizer found in $option(top)"
}

foreach cell [get_cells *] {
  incr cells([unit_of [get_full_name $cell]/])
}

# Worst path of each unit, one report for all
set worst_pins {}
foreach unit $unit_order {
  if {$worst_pin($unit) ne ""} {
    lappend worst_pins $worst_pin($unit)
  }
}
if {[llength $worst_pins] > 0} {
  report_checks -to $worst_pins -path_count [llength $worst_pins] > $option(out)/paths.txt
}

# Split the report by endpoint, counting the cells after the launching one
set report [open $option(out)/paths.txt]
set path_file {}
foreach line [split [read $report] "\n"] {
  if {[regexp {^Endpoint (\S+),} $line -> endpoint_name]} {
    if {$path_file ne ""} {
      close $path_file
    }
    set unit [unit_of $endpoint_name]
    set depth($unit) -1
    set path_file [open $option(out)/paths/$unit.txt w]
  }
  if {$path_file ne ""} {
    puts $path_file $line
    if {[string match "* -> *" $line]} {
      incr depth($unit)
    }
  }
}
if {$path_file ne ""} {
  close $path_file
}
close $report

# The worst failing path of each unit again, with pin loads alone. Where it
# still fails the logic is too deep, whatever the layout makes of the wires.
foreach unit $unit_order {
  set bare($unit) -
}
set failing_pins {}
foreach unit $unit_order {
  if {$worst_pin($unit) ne "" && $worst($unit) < 0} {
    lappend failing_pins $worst_pin($unit)
  }
}
if {[llength $failing_pins] > 0} {
  report_checks -no_wires -to $failing_pins -path_count [llength $failing_pins] \
    > $option(out)/paths_no_wires.txt
  set report [open $option(out)/paths_no_wires.txt]
  foreach line [split [read $report] "\n"] {
    if {[regexp {^Endpoint (\S+), slack (\S+)} $line -> endpoint_name slack]} {
      set unit [unit_of $endpoint_name]
      set bare($unit) [format %.1f $slack]
    }
  }
  close $report
}

# Unit table, with the slack of the worst path again under pin loads alone
set table [open $option(out)/units.txt w]
puts $table [format "%-10s %9s %10s %12s %8s %6s %10s %8s %11s  %s" \
  unit cells slack_ps tns_ps failing depth bare_ps resets recovery_ps endpoint]
foreach unit $unit_order {
  if {$worst_pin($unit) eq "" && $cells($unit) == 0} {
    continue
  }
  set recovery -
  if {$reset_count($unit) > 0} {
    set recovery [format %.1f $reset_worst($unit)]
  }
  if {$worst_pin($unit) eq ""} {
    puts $table [format "%-10s %9d %10s %12s %8s %6s %10s %8d %11s  %s" \
      $unit $cells($unit) - - - - - $reset_count($unit) $recovery -]
    continue
  }
  if {![info exists depth($unit)]} {
    error "no path reported for unit $unit"
  }
  puts $table [format "%-10s %9d %10.1f %12.1f %8d %6d %10s %8d %11s  %s" \
    $unit $cells($unit) $worst($unit) $negative($unit) $failing($unit) $depth($unit) \
    $bare($unit) $reset_count($unit) $recovery [get_full_name $worst_pin($unit)]]
}
close $table

# Worst recovery path of each unit, and the reset registers left untimed
set reset_pins [reset_worst_pins]
if {[llength $reset_pins] > 0} {
  report_checks -to $reset_pins -path_count [llength $reset_pins] > $option(out)/recovery.txt
}
set untimed_file [open $option(out)/reset_untimed.txt w]
foreach register $reset_untimed {
  puts $untimed_file $register
}
close $untimed_file
if {$top_label eq "top" && [llength $reset_untimed] > 0} {
  error "[llength $reset_untimed] reset registers are not timed, listed in reset_untimed.txt"
}
