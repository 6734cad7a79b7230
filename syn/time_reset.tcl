# Reset pins timed from the clock tree on
# Until placement the reset is one unbuffered net and the constraints leave
# its pins untimed. Placement has buffered it by now, so the exception that
# apy.sdc made under APY_TIME_RESET = 0 is taken back.
set ::env(APY_TIME_RESET) 1
unset_path_exceptions -to [all_registers -async_pins]
