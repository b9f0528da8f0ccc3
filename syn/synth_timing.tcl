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

# ============================================================================
# Reset paths to the store macros
# ============================================================================

# Searched before the false path below, which would hide them
lassign [reset_store_check] store_pins reset_paths reset_worst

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
set written_text [read $channel]
close $channel
lassign [port_delay_check $written_text] ports_checked ports_complete port_faults

# The 1687 client bounds are timed only after placement, when the inputs are
# buffered, so here they must only be present, and their endpoints are left
# out of the table below
set client_bounds    [path_delay_bounds $written_text]
set client_endpoints {}
if { [llength [get_ports -quiet $client_input_names]] > 0 } {
  foreach port $client_input_names {
    foreach bound {max min} {
      if { ![dict exists $client_bounds $port $bound] } {
        lappend port_faults "no set_${bound}_delay from $port"
      }
    }
    foreach path [find_timing_paths -from [get_ports $port] -path_delay max -corner $corner] {
      lappend client_endpoints [get_full_name [get_property $path endpoint]]
    }
  }
}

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
  if { $slack == "" || $slack == "INF" || [lsearch -exact $client_endpoints [get_full_name $pin]] >= 0 } {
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
append_line $summary [format "reset_store_paths    %d" $reset_paths]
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
puts "reset paths to store macros: $reset_paths of $store_pins request, write-enable and address pins"
if { $reset_paths > 0 } {
  puts "worst: $reset_worst"
  lappend port_faults "$reset_paths store macro pins reached from rst_ni through an asynchronous clear or preset"
}
if { $store_pins == 0 && ($macros > 0 || $::env(DESIGN_NAME) == "amb_top") } {
  lappend port_faults "no store macro request, write-enable or address pin found"
}
foreach text $port_faults {
  puts "FAIL $text"
}
if { [llength $port_faults] > 0 } {
  exit 1
}
