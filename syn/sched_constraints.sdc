# ============================================================================
# sched_constraints.sdc : power scheduler timing constraints, ps
# ============================================================================

set clk_period   3125.0
set io_max       [expr {$clk_period * 0.30}]
set io_min       0.0
set capture_hold 30.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup keeps 60 ps for jitter and skew, hold 20 ps for variation after
# clock tree synthesis, as for amb_top
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold  20.0 [get_clocks clk]

# The APB master, the PMU's budget register and the tiles' grant inputs sit
# on the same clock tree, balanced to this block, so every port delay counts
# from the clock arrival at one flop of this block (-reference_pin). An input
# then arrives no earlier than the insertion delay of each corner, and an
# output must hold past the neighbour's capture edge by its hold time, at most
# 30 ps for an ASAP7 flop at either corner, so its minimum delay is negative.
set sinks {}
foreach pin [all_registers -edge_triggered -clock_pins] {
  if { [string match *DFF* [get_property [get_cells -of_objects $pin] ref_name]] } {
    lappend sinks [get_full_name $pin]
  }
}
set reference_pin [get_pins [lindex [lsort -dictionary $sinks] 0]]

set inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock clk -reference_pin $reference_pin $inputs
set_input_delay  -min $io_min -clock clk -reference_pin $reference_pin $inputs
set_output_delay -max $io_max -clock clk -reference_pin $reference_pin [all_outputs]
set_output_delay -min [expr {-$capture_hold}] -clock clk -reference_pin $reference_pin [all_outputs]

# Requests, costs and active levels come from the tiles' own clocks and enter
# through the synchronizer wrapper, so no path from them is timed
set_false_path -from [get_ports {tile_req_i[*] tile_units_i[*] tile_active_i[*]}]
