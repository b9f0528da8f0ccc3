# ============================================================================
# synth_timing.tcl : slow-corner timing before placement
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] port_delays.tcl]
load_design 1_synth.odb 1_synth.sdc

set corner  WC
set margin  625.0
set report  $::env(REPORTS_DIR)/synth_timing.rpt
set summary $::env(REPORTS_DIR)/synth_timing_units.txt

# The reset reaches every flop on one unbuffered net before placement, so its
# recovery and removal checks are dropped here and left to the layout run
set_false_path -from [get_ports rst_ni]

proc append_line { file line } {
  set channel [open $file a]
  puts $channel $line
  close $channel
}

# ============================================================================
# Port delays
# ============================================================================

# The constraints are written out first, so that every port is named on its
# own line whatever variables the source SDC uses
set written $::env(REPORTS_DIR)/synth_timing.sdc
write_sdc -no_timestamp $written
set channel [open $written r]
lassign [port_delay_check [read $channel]] ports_checked ports_complete port_faults
close $channel

# ============================================================================
# Endpoints by unit
# ============================================================================

# A flat netlist keeps the instance path in the name of every flop and macro.
# The bisection datapath sits inside u_seq and is listed as a unit of its own.
proc unit_of { name } {
  if { [regexp {[./](u_bisect)[./]} $name -> unit] } {
    return $unit
  }
  if { [regexp {^\\?(u_[a-z_]+)[./]} $name -> unit] } {
    return $unit
  }
  return top
}

set count [dict create]
set tight [dict create]
set worst [dict create]

foreach pin [concat [all_registers -data_pins] [all_outputs]] {
  set slack [get_property $pin slack_max]
  if { $slack == "" || $slack == "INF" } {
    continue
  }
  set unit [unit_of [get_full_name $pin]]
  dict incr count $unit
  if { $slack < $margin } {
    dict incr tight $unit
  }
  if { ![dict exists $worst $unit] || $slack < [lindex [dict get $worst $unit] 0] } {
    dict set worst $unit [list $slack $pin]
  }
}

if { [dict size $worst] == 0 } {
  puts stderr "no timed endpoint"
  exit 1
}

# ============================================================================
# Worst path of each unit
# ============================================================================

# Cells between the launch and capture points
proc logic_depth { path } {
  set outputs 0
  foreach point [get_property $path points] {
    set pin [get_property $point pin]
    if { ![get_property $pin is_port] && [get_property $pin direction] == "output" } {
      incr outputs
    }
  }
  if { ![get_property [get_property $path startpoint] is_port] } {
    incr outputs -1
  }
  return $outputs
}

set cells      [llength [get_cells *]]
set macros     [llength [get_cells -filter "ref_name =~ fakeram*" *]]
set reset_pins [llength [get_pins -of_objects [get_nets rst_ni] -filter "direction == input"]]
set worst_all  [tcl::mathfunc::min {*}[lmap entry [dict values $worst] { lindex $entry 0 }]]

close [open $report w]
close [open $summary w]
append_line $summary [format "worst_slack          %.1f" $worst_all]
append_line $summary [format "cells                %d" $cells]
append_line $summary [format "macros               %d" $macros]
append_line $summary [format "reset_pins_excluded  %d" $reset_pins]
append_line $summary [format "ports_checked        %d" $ports_checked]
append_line $summary [format "ports_min_max        %d" $ports_complete]
append_line $summary [format "%-11s %9s %6s %8s %6s  %-48s %s" unit endpoints tight slack \
                        depth startpoint endpoint]

foreach unit [lsort [dict keys $worst]] {
  set pin   [lindex [dict get $worst $unit] 1]
  set path  [find_timing_paths -path_delay max -corner $corner -to $pin]
  set start [get_full_name [get_property $path startpoint]]
  set end   [get_full_name [get_property $path endpoint]]
  set below [expr { [dict exists $tight $unit] ? [dict get $tight $unit] : 0 }]
  append_line $summary [format "%-11s %9d %6d %8.1f %6d  %-48s %s" $unit \
                          [dict get $count $unit] $below [get_property $path slack] \
                          [logic_depth $path] $start $end]

  append_line $report "==== $unit"
  report_checks -path_delay max -corner $corner -to $pin -fields {fanout cap slew} >> $report
}

append_line $report "==== area"
report_design_area >> $report

# ============================================================================
# Port delay result
# ============================================================================

puts "port delays: $ports_checked ports checked, $ports_complete with a min and a max delay"
foreach text $port_faults {
  puts "FAIL $text"
}
if { [llength $port_faults] > 0 } {
  exit 1
}
