# ============================================================================
# constraints.sdc : block timing constraints, ASAP7 units in ps
# ============================================================================

set clk_period   3125.0
set io_max       [expr {$clk_period * 0.30}]
set io_min       0.0
set capture_hold 30.0
set client_max   80.0
set client_min   -80.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup keeps 60 ps for jitter and skew. A hold check launches and captures
# on the same edge, so jitter drops out, and after clock tree synthesis the
# skew is timed on the propagated clock, so hold keeps 20 ps for variation.
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold  20.0 [get_clocks clk]

# ============================================================================
# Port delays
# ============================================================================

# Neighbours are clocked from the same tree and balanced to this block, so
# every port delay counts from the clock arrival at one flop of this block
# (-reference_pin) and follows the insertion delay of each corner, which the
# clock tree of the default build puts at 243 to 280 ps at BC and 369 to 419
# ps at WC after CTS. An input launched there arrives no earlier than that
# flop's clock. An output must hold past the neighbour's capture edge by its
# hold time, at most 30 ps for an ASAP7 flop at either corner, so the minimum
# output delay is negative. pnr_report.tcl fails when the reference flop lies
# more than the 20 ps hold uncertainty from the tree's median insertion delay.
set sinks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend sinks [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort -dictionary $sinks] 0]]

set client_inputs [get_ports -quiet {ijtag_tck_i ijtag_reset_ni ijtag_select_i ijtag_capture_en_i
                                     ijtag_shift_en_i ijtag_update_en_i ijtag_si_i}]
set client_names  [lmap port $client_inputs { get_full_name $port }]
set inputs {}
foreach port [all_inputs -no_clocks] {
  if { [lsearch -exact $client_names [get_full_name $port]] < 0 } {
    lappend inputs $port
  }
}

set_input_delay  -max $io_max -clock clk -reference_pin $reference_pin $inputs
set_input_delay  -min $io_min -clock clk -reference_pin $reference_pin $inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min [expr {-$capture_hold}] -clock clk -reference_pin $reference_pin [all_outputs]

# The power cost and activity outputs cross the die to the power scheduler,
# which takes them through its own synchronizers, so half a period is left
# for that route. A unit laid out alone has none of these ports.
set sched_max     [expr {$clk_period * 0.50}]
set sched_outputs [get_ports -quiet {pwr_units_o[*] pwr_active_o}]
if { [llength $sched_outputs] > 0 } {
  set_output_delay -max $sched_max -clock clk -reference_pin $reference_pin $sched_outputs
}

# ============================================================================
# Asynchronous inputs
# ============================================================================

# Acknowledges, TDR inputs and 1687 client inputs are asynchronous to clk_i
# and enter through the two-flop synchronizer wrapper. A unit laid out alone
# may have none of these ports.
set async_inputs [concat [get_ports -quiet {pwr_grant_i quiesce_ack_i tile_reset_ack_i tck_i tdi_i
                                            tdr_select_i capture_dr_i shift_dr_i update_dr_i
                                            tap_reset_i}] $client_inputs]

# No path from the acknowledges and the TDR inputs is timed. The TDR takes
# TDI and the TAP states half a TCK period away from their changes.
set false_inputs {}
foreach port $async_inputs {
  if { [lsearch -exact $client_names [get_full_name $port]] < 0 } {
    lappend false_inputs $port
  }
}
if { [llength $false_inputs] > 0 } {
  set_false_path -from $false_inputs
}

# The 1687 client takes ijtag_si_i with the last low sample of TCK and the
# other inputs with the last high one, which is right only while TCK reaches
# its first synchronizer flop later than the other inputs reach theirs by
# less than the segment's clock-to-output delay less the flop's hold time.
# Each of the seven paths is therefore bounded from the pin, with the flop's
# setup and hold time, to between -80 and 80 ps instead of being false. The
# bounds leave out the clock latency, because one window must hold at both
# corners, whose insertion delays differ by about 140 ps. The minimum sits
# low enough that hold repair, with its margin, never buffers one of these
# paths and skews it against the others. pnr_report.tcl adds each flop's own
# clock and fails on a skew above 8 ps at BC or 20 ps at WC, half of the
# ASAP7 flop's clock-to-output delay less its hold time.
if { [llength $client_inputs] > 0 } {
  set_input_delay 0.0 -clock clk $client_inputs
  set_max_delay $client_max -ignore_clock_latency -from $client_inputs
  set_min_delay $client_min -ignore_clock_latency -from $client_inputs
}
