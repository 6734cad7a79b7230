# Apiary-NTT constraints, one clock at 400 MHz
# The ASAP7 standard cell libraries count time in picoseconds and
# capacitance in femtofarads, and the first library read sets the units.

set clock_period 2500.0

create_clock -name clk -period $clock_period [get_ports clk]

# Port budgets
# The AXI ports are taken to be registered on the far side, so we give the
# outside a fifth of the period each way and a small hold margin.
set input_delay_max [expr {0.2 * $clock_period}]
set input_delay_min 20.0
set output_delay_max [expr {0.2 * $clock_period}]
set output_delay_min -20.0

set data_inputs [all_inputs -no_clocks]

set_input_delay -clock clk -max $input_delay_max $data_inputs
set_input_delay -clock clk -min $input_delay_min $data_inputs
set_output_delay -clock clk -max $output_delay_max [all_outputs]
set_output_delay -clock clk -min $output_delay_min [all_outputs]

set_driving_cell -lib_cell BUFx2_ASAP7_75t_R -pin Y $data_inputs
set_load 2.0 [all_outputs]

# Fan-out limit, so that synthesis builds the trees it times
set_max_fanout 24 [current_design]

# Reset
# In a top, rst_n reaches only the clear pins of the reset synchronizer. Reset
# asserts asynchronously and the synchronizer's first stage retimes its
# release, so that input is a false path, the only lasting exception on a
# reset pin. Every other reset pin is timed for recovery and removal from the
# copy of the synchronizer's last stage that drives it. Each copy's net is the
# reset port of one unit or core, which that unit's layout buffers and times
# from its port under the input budget, so the whole design takes the net as
# ideal.
set reset_copies [get_cells -quiet u_rst_sync.g_copy*]
if {[llength $reset_copies] > 0} {
  set_false_path -from [get_ports rst_n]
  set_ideal_network [get_nets u_rst_sync.g_copy*.release_q]
}

# Reset pins until the reset nets are buffered
# Synthesis leaves reset nets to layout, and until placement they are
# unbuffered, so their recovery checks say nothing about the chip and must not
# steer synthesis or placement. Once the nets are built, the layout flow (after
# placement) and the timing of the whole design (after synthesis) set
# APY_TIME_RESET to 1 and take this exception back (syn/time_reset.tcl).
if {![info exists ::env(APY_TIME_RESET)] || !$::env(APY_TIME_RESET)} {
  set_false_path -to [all_registers -async_pins]
}
