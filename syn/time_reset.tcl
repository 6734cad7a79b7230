# Reset pins timed once the reset nets are built
# Until placement the constraints leave the reset pins untimed. The layout flow
# runs this hook before the clock tree, once placement has buffered the reset
# nets, and the timing of the whole design runs it after synthesis, with the
# nets of the synchronizer's copies ideal. The exception that apy.sdc made
# under APY_TIME_RESET = 0 is taken back, and the false path from rst_n into
# the synchronizer stays. A block without reset pins (the RNS tile buffer) has
# no exception to take back.
set ::env(APY_TIME_RESET) 1
set reset_pins [all_registers -async_pins]
if {[llength $reset_pins] > 0} {
  unset_path_exceptions -to $reset_pins
}
