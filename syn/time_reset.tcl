# Reset pins timed from the clock tree on
# A block's reset enters at its port, and until placement the constraints
# leave its pins untimed. Placement has buffered that net by now, so the
# exception that apy.sdc made under APY_TIME_RESET = 0 is taken back. A block
# that holds the reset synchronizer (a top) had no such exception, and a block
# without reset pins (the RNS tile buffer) has none to take back.
set ::env(APY_TIME_RESET) 1
set reset_pins [all_registers -async_pins]
if {[llength [get_cells -quiet u_rst_sync.g_copy*]] == 0 && [llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
