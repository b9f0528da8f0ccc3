# ============================================================================
# sched_constraints.sdc : power scheduler timing constraints, ps
# ============================================================================

set clk_period 3125.0
set io_max     [expr {$clk_period * 0.30}]
set io_min     400.0

create_clock -name clk -period $clk_period [get_ports clk_i]

# Setup keeps 60 ps for jitter and skew, hold 20 ps for variation after
# clock tree synthesis, as for amb_top
set_clock_uncertainty -setup 60.0 [get_clocks clk]
set_clock_uncertainty -hold  20.0 [get_clocks clk]

# The APB master, the PMU's budget register and the tiles' grant inputs sit
# on the same clock tree, so the minimum delays are not zero
set inputs [all_inputs -no_clocks]
set_input_delay  -max $io_max -clock clk $inputs
set_input_delay  -min $io_min -clock clk $inputs
set_output_delay -max $io_max -clock clk [all_outputs]
set_output_delay -min $io_min -clock clk [all_outputs]

# Requests, costs and active levels come from the tiles' own clocks and enter
# through the synchronizer wrapper, so no path from them is timed
set_false_path -from [get_ports {tile_req_i[*] tile_units_i[*] tile_active_i[*]}]
