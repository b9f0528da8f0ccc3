# ============================================================================
# constraints.sdc : block timing constraints, ASAP7 units in ps
# ============================================================================

set clk_period 3125.0
set io_max     [expr {$clk_period * 0.30}]
set io_min     400.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup keeps 60 ps for jitter and skew. A hold check launches and captures
# on the same edge, so jitter drops out, and after clock tree synthesis the
# skew is timed on the propagated clock, so hold keeps 20 ps for variation.
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold  20.0 [get_clocks clk]

# The minimum delays stand for neighbours clocked from the same tree, whose
# insertion delay is about that of this block, so they are not zero
set inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock clk $inputs
set_input_delay  -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Acknowledges and TAP signals are asynchronous to clk_i and enter through
# the two-flop synchronizer wrapper, so no path from them is timed. A unit
# laid out alone may have none of these ports.
set async_inputs [get_ports -quiet {pwr_grant_i quiesce_ack_i tile_reset_ack_i tck_i tdi_i
                                    tdr_select_i capture_dr_i shift_dr_i update_dr_i tap_reset_i}]
if { [llength $async_inputs] > 0 } {
  set_false_path -from $async_inputs
}

# The power cost and activity outputs cross the die to the power scheduler,
# which takes them through its own synchronizers, so half a period is left
# for that route. A unit laid out alone has none of these ports.
set sched_max     [expr {$clk_period * 0.50}]
set sched_outputs [get_ports -quiet {pwr_units_o[*] pwr_active_o}]
if { [llength $sched_outputs] > 0 } {
  set_output_delay -max $sched_max -clock clk $sched_outputs
  set_output_delay -min $io_min    -clock clk $sched_outputs
}
