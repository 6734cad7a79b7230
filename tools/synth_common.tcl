# Libraries and units, for synthesis and for the timing of its netlist

# Libraries
# Standard cells first, because the first library sets the units (ps), then
# the memory macros, whose own libraries count in ns.
set lib_dir $option(platform)/lib/NLDM
set library_files {}
foreach name {
  asap7sc7p5t_INVBUF_RVT_SS_nldm_220122.lib.gz
  asap7sc7p5t_SIMPLE_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_AO_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_OA_RVT_SS_nldm_211120.lib.gz
  asap7sc7p5t_SEQ_RVT_SS_nldm_220123.lib
  fakeram7_256x256.lib
  fakeregfile_128x64.lib
} {
  lappend library_files $lib_dir/$name
}

# Units by instance name
array set unit_of_instance {
  u_lane      lane
  u_exec      exec
  u_seq       seq
  u_spad      spad
  u_twiddle   twiddle
  u_mover     mover
  u_keyport   keyport
  u_noc       noc
  u_keymem    keymem
  u_dma       dma
  u_dispatch  dispatch
  u_host_regs host_regs
  u_core      core
  u_ctrl      ctrl
  u_mac       mac
  u_table     table
  u_tile      tile
  u_keyfifo   keyfifo
  u_obuf      obuf
  u_share0_lane lane
  u_share1_lane lane
  u_cross     cross
  u_mask      mask
  u_seed      seed
  u_trivium   trivium
  u_reduce    reduce
  u_rd        dma_rd
  u_wr        dma_wr
}
# The masked core names its masked lanes u_lane, where the engine's core has
# its butterfly lanes
if {$option(top) eq "apy_msk_top"} {
  set unit_of_instance(u_lane) msk_lane
}
set unit_order {
  lane msk_lane cross exec seq spad twiddle mover keyport core noc keymem ctrl mac table tile keyfifo
  obuf mask trivium seed reduce dma dma_rd dma_wr dispatch host_regs top
}

# A unit built alone shows its own logic under its module name
set top_label [expr {$option(top) in {apy_top apy_rns_top apy_msk_top} ? "top" : $option(top)}]

# Unit of a pin or cell name
# Kept levels are joined by a slash and flattened ones by a dot, so the last
# kept instance before the cell names the unit.
proc unit_of {name} {
  global unit_of_instance top_label
  set levels [lrange [split $name /] 0 end-1]
  for {set i [expr {[llength $levels] - 1}]} {$i >= 0} {incr i -1} {
    set instance [lindex [split [lindex $levels $i] .] end]
    if {[info exists unit_of_instance($instance)]} {
      return $unit_of_instance($instance)
    }
  }
  return $top_label
}

set unit_order [lreplace $unit_order end end $top_label]

# Reset registers by unit
# A register counts once, timed if any of its clear and set pins is, because
# the other one of the pair is tied off. Only the synchronizer's own flops
# may stay untimed, since their input is a false path. The worst slack of
# each unit goes into reset_worst and reset_pin, by the property given.
proc reset_registers {slack_property} {
  global unit_order reset_count reset_worst reset_pin reset_untimed reset_synchronizer
  foreach unit $unit_order {
    set reset_count($unit) 0
    set reset_worst($unit) 1e30
    set reset_pin($unit) {}
  }
  set reset_untimed {}
  set reset_synchronizer 0
  array set timed {}
  foreach pin [all_registers -async_pins] {
    set name [get_full_name $pin]
    set register [string range $name 0 [expr {[string last / $name] - 1}]]
    set slack [get_property $pin $slack_property]
    if {![info exists timed($register)]} {
      set timed($register) 0
    }
    if {![string is double -strict $slack] || $slack >= 1e29} {
      continue
    }
    set unit [unit_of $name]
    if {!$timed($register)} {
      set timed($register) 1
      incr reset_count($unit)
    }
    if {$slack < $reset_worst($unit)} {
      set reset_worst($unit) $slack
      set reset_pin($unit) $pin
    }
  }
  foreach register [array names timed] {
    if {$timed($register)} {
      continue
    }
    if {[string match u_rst_sync.* $register]} {
      incr reset_synchronizer
    } else {
      lappend reset_untimed $register
    }
  }
}

# Worst reset pin of every unit that has one, as reset_registers left them
proc reset_worst_pins {} {
  global unit_order reset_pin
  set pins {}
  foreach unit $unit_order {
    if {$reset_pin($unit) ne ""} {
      lappend pins $reset_pin($unit)
    }
  }
  return $pins
}
