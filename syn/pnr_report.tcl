# ============================================================================
# pnr_report.tcl : layout figures and release check
# ============================================================================

source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [file normalize [info script]]] port_delays.tcl]

set reports $::env(REPORTS_DIR)
set logs    $::env(LOG_DIR)
set results $::env(RESULTS_DIR)
set corners {WC BC}
set summary $reports/pnr_report.txt
set faults  {}

proc fault { text } {
  lappend ::faults $text
}

proc read_text { path } {
  if { ![file exists $path] } {
    puts stderr "FAIL missing report $path"
    exit 1
  }
  set channel [open $path r]
  set text [read $channel]
  close $channel
  return $text
}

# One number after a pattern, or the run fails
proc parse_number { text pattern what } {
  if { ![regexp -line -- "$pattern\\s*(-?\[0-9.\]+(?:\[eE\]\[-+\]?\[0-9\]+)?)" $text -> value] } {
    puts stderr "FAIL no value for $what"
    exit 1
  }
  return $value
}

proc metric { text key } {
  return [parse_number $text "\"[string map {: \\:} $key]\":" $key]
}

# ============================================================================
# Final database
# ============================================================================

foreach name {6_final.odb 6_final.sdc 6_final.spef} {
  if { ![file exists $results/$name] } {
    puts stderr "FAIL missing result $results/$name"
    exit 1
  }
}
load_design 6_final.odb 6_final.sdc
read_spef $results/6_final.spef
set_propagated_clock [all_clocks]

# ============================================================================
# Flow reports
# ============================================================================

set finish  [read_text $reports/6_finish.rpt]
set final   [read_text $logs/6_report.json]
set route   [read_text $logs/5_2_route.json]
read_text $reports/drt_antennas.log
read_text $reports/5_route_drc.rpt

set area        [metric $final finish__design__instance__area]
set utilization [metric $final finish__design__instance__utilization]
set stdcells    [metric $final finish__design__instance__count__stdcell]
set macros      [metric $final finish__design__instance__count__macros]
set drc         [metric $route detailedroute__route__drc_errors]
set antenna_net [metric $route detailedroute__antenna__violating__nets]
set antenna_pin [metric $route detailedroute__antenna__violating__pins]

set slew_count    [parse_number $finish {^max slew violation count} "max slew count"]
set cap_count     [parse_number $finish {^max cap violation count} "max capacitance count"]
set fanout_count  [parse_number $finish {^max fanout violation count} "max fanout count"]
set fanout_limit  [parse_number $finish {max_fanout_check_limit\n-+\n} "max fanout limit"]

# Total power of each corner from the report_power section
set power [dict create]
set in_power 0
set corner ""
foreach line [split $finish "\n"] {
  if { [regexp {report_power$} $line] } {
    set in_power 1
  } elseif { $in_power && [regexp {^=+$} $line] } {
    set in_power 0
  } elseif { $in_power } {
    regexp {^Corner: (\S+)} $line -> corner
    if { [regexp {^Total\s+\S+\s+\S+\s+\S+\s+(\S+)} $line -> watts] } {
      dict set power $corner $watts
    }
  }
}
foreach corner $corners {
  if { ![dict exists $power $corner] || ![string is double -strict [dict get $power $corner]] } {
    puts stderr "FAIL no total power for corner $corner"
    exit 1
  }
}

# Wall time and peak memory over the step logs
set seconds 0.0
set peak_kb 0
set steps   0
foreach log [glob -nocomplain $logs/\[1-6\]_*.log] {
  foreach {-> clock kb} [regexp -all -inline -- \
      {Elapsed time: ([0-9:.]+)\[h:\]min:sec\.[^\n]*Peak memory: ([0-9]+)KB} [read_text $log]] {
    set total 0.0
    foreach field [split $clock :] {
      set total [expr { $total * 60 + [scan $field %f] }]
    }
    set seconds [expr { $seconds + $total }]
    set peak_kb [expr { max($peak_kb, $kb) }]
    incr steps
  }
}
if { $steps == 0 } {
  puts stderr "FAIL no step times in $logs"
  exit 1
}

# ============================================================================
# Timing per corner
# ============================================================================

set slack [dict create]
foreach corner $corners {
  dict set slack $corner setup [sta::worst_slack -max -scene $corner]
  dict set slack $corner hold [sta::worst_slack -min -scene $corner]
  foreach check {setup hold} {
    set value [dict get $slack $corner $check]
    if { ![string is double -strict $value] } {
      puts stderr "FAIL no $check slack at $corner"
      exit 1
    }
    if { $value < 0 } {
      fault [format "negative %s slack %.1f ps at %s" $check $value $corner]
    }
  }
}

# Failing hold paths by the kind of their start and end, so that port
# delays, store macro pins and flop-to-flop paths can be told apart
proc pin_kind { pin } {
  if { [get_ports -quiet [get_full_name $pin]] != "" } {
    return port
  }
  set cell [get_property [get_cells -of_objects $pin] ref_name]
  if { [string match fakeram* $cell] } {
    return macro
  }
  return flop
}

set hold_kinds [dict create]
foreach corner $corners {
  if { [dict get $slack $corner hold] >= 0 } {
    continue
  }
  set paths [find_timing_paths -path_delay min -scene $corner -slack_max 0.0 \
               -group_path_count 100000 -endpoint_path_count 1]
  foreach path $paths {
    set key "$corner [pin_kind [get_property $path startpoint]] to [pin_kind [get_property $path endpoint]]"
    dict incr hold_kinds $key
  }
}

# ============================================================================
# Clock insertion delay
# ============================================================================

# The port delays count from the clock arrival at one reference flop, which
# stands for the neighbours of this block. It must lie within the 20 ps hold
# uncertainty of the tree's median insertion delay at every corner.
set reference_tolerance 20.0
set sdc_final [read_text $results/6_final.sdc]
set reference_pins [lsort -unique [regexp -all -inline {\-reference_pin \[get_pins \{[^\}]+\}\]} $sdc_final]]
set insertion [dict create]
if { [llength $reference_pins] != 1 } {
  fault "[llength $reference_pins] reference pins in the port delays, not one"
} else {
  regexp {\{([^\}]+)\}} [lindex $reference_pins 0] -> reference_name
  set reference_data [get_pins -quiet [regsub {/[^/]+$} $reference_name /D]]
  foreach corner $corners {
    set delays {}
    foreach path [find_timing_paths -path_delay max -scenes $corner -group_path_count 1000000 \
                    -endpoint_path_count 1] {
      if { [get_property $path endpoint_clock] != "" && ![get_property [get_property $path endpoint] is_port] } {
        lappend delays [expr { 1e12 * [$path target_clk_delay] }]
      }
    }
    set reference ""
    if { $reference_data != "" } {
      set path [find_timing_paths -to $reference_data -path_delay max -scenes $corner]
      if { $path != "" } {
        set reference [expr { 1e12 * [$path target_clk_delay] }]
      }
    }
    if { [llength $delays] == 0 || $reference == "" } {
      puts stderr "FAIL no clock insertion delay at $corner"
      exit 1
    }
    set delays [lsort -real $delays]
    set median [lindex $delays [expr { [llength $delays] / 2 }]]
    dict set insertion $corner [list [lindex $delays 0] $median [lindex $delays end] $reference]
    if { abs($reference - $median) > $reference_tolerance } {
      fault [format "reference flop insertion delay %.1f ps is %.1f ps from the median at %s" \
               $reference [expr { $reference - $median }] $corner]
    }
  }
}

# ============================================================================
# 1687 client inputs and store reset paths
# ============================================================================

lassign [client_skew_check $sdc_final $corners] client_lines client_faults
foreach text $client_faults {
  fault $text
}

lassign [reset_store_check] store_pins reset_paths reset_worst
if { $store_pins == 0 && ($macros > 0 || $::env(DESIGN_NAME) == "amb_top") } {
  fault "no store macro request, write-enable or address pin found"
}
if { $reset_paths > 0 } {
  fault "$reset_paths store macro pins reached from rst_ni through an asynchronous clear or preset, worst $reset_worst"
}

# ============================================================================
# Unconstrained endpoints
# ============================================================================

# Ports that the SDC exempts with set_false_path -from
set sdc_text [regsub -all {\\\n} [read_text $results/6_final.sdc] " "]
set exempt {}
foreach line [split $sdc_text "\n"] {
  if { [regexp {^set_false_path\s.*-from} $line] } {
    foreach {-> port} [regexp -all -inline {get_ports \{([^\}]+)\}} $line] {
      lappend exempt $port
    }
  }
}

# Every port but the clock has its own minimum and maximum delay
lassign [port_delay_check $sdc_text] ports_checked ports_complete port_faults
foreach text $port_faults {
  fault $text
}

# Every exception of the source SDC sits in a paragraph that opens with a
# comment, which gives its reason
set commented 0
set first 1
foreach line [split [read_text $::env(SDC_FILE)] "\n"] {
  if { [string trim $line] == "" } {
    set first 1
    continue
  }
  if { $first } {
    set commented [regexp {^\s*#} $line]
    set first 0
  }
  if { [regexp {^\s*(set_false_path|set_multicycle_path|set_max_delay|set_min_delay|set_disable_timing)} \
          $line -> command] && !$commented } {
    fault "$command without a reason in $::env(SDC_FILE)"
  }
}

set endpoint_file $reports/pnr_unconstrained.txt
check_setup -unconstrained_endpoints -verbose > $endpoint_file
set unconstrained 0
set unexplained 0
foreach line [split [read_text $endpoint_file] "\n"] {
  if { ![regexp {^\s+(\S+)$} $line -> name] } {
    continue
  }
  incr unconstrained
  set object [get_pins -quiet $name]
  if { $object == "" } {
    set object [get_ports -quiet $name]
  }
  set starts [get_fanin -to $object -startpoints_only]
  set named [expr { [llength $starts] > 0 }]
  foreach start $starts {
    if { [lsearch -exact $exempt [get_full_name $start]] < 0 } {
      set named 0
    }
  }
  if { !$named } {
    incr unexplained
    fault "unconstrained endpoint $name is not behind a port of set_false_path -from"
  }
}

# ============================================================================
# Routing and electrical rules
# ============================================================================

set routed [design_is_routed]
if { !$routed } {
  fault "unrouted nets"
}
if { $drc != 0 } {
  fault "$drc router DRC violations"
}
if { $antenna_net != 0 || $antenna_pin != 0 } {
  fault "antenna violations on $antenna_net nets and $antenna_pin pins"
}
foreach {count what} [list $slew_count "max slew" $cap_count "max capacitance" $fanout_count "max fanout"] {
  if { $count != 0 } {
    fault "$count $what violations"
  }
}

# ============================================================================
# Summary
# ============================================================================

set lines {}
lappend lines [format "%-28s %s" design $::env(DESIGN_NAME)]
lappend lines [format "%-28s %.1f um2" area $area]
lappend lines [format "%-28s %.1f %%" utilization [expr { 100.0 * $utilization }]]
lappend lines [format "%-28s %d" "standard cells" $stdcells]
lappend lines [format "%-28s %d" macros $macros]
foreach corner $corners {
  lappend lines [format "%-28s %.1f ps" "worst setup slack $corner" [dict get $slack $corner setup]]
  lappend lines [format "%-28s %.1f ps" "worst hold slack $corner" [dict get $slack $corner hold]]
}
dict for {key count} $hold_kinds {
  lappend lines [format "%-28s %d endpoints" "hold failing, $key" $count]
}
lappend lines [format "%-28s %d" "ports with min and max delay" $ports_complete]
dict for {corner figures} $insertion {
  lassign $figures low median high reference
  lappend lines [format "%-28s %.1f to %.1f ps, median %.1f ps, reference flop %.1f ps" \
                   "clock insertion delay $corner" $low $high $median $reference]
}
foreach line $client_lines {
  lappend lines $line
}
lappend lines [format "%-28s %d of %d store pins" "reset paths to store macros" $reset_paths $store_pins]
lappend lines [format "%-28s %s" "all nets routed" [expr { $routed ? "yes" : "no" }]]
lappend lines [format "%-28s %d" "router DRC violations" $drc]
lappend lines [format "%-28s %d nets, %d pins" "antenna violations" $antenna_net $antenna_pin]
lappend lines [format "%-28s %d" "max slew violations" $slew_count]
lappend lines [format "%-28s %d" "max cap violations" $cap_count]
lappend lines [format "%-28s %d (limit %s)" "max fanout violations" $fanout_count \
                 [expr { $fanout_limit >= 1e29 ? "none set" : $fanout_limit }]]
lappend lines [format "%-28s %d, %d behind false paths" "unconstrained endpoints" \
                 $unconstrained [expr { $unconstrained - $unexplained }]]
foreach corner $corners {
  lappend lines [format "%-28s %.3f mW" "power $corner, default activity" [expr { 1e3 * [dict get $power $corner] }]]
}
lappend lines [format "%-28s %.1f min over %d steps" "flow wall time" [expr { $seconds / 60 }] $steps]
lappend lines [format "%-28s %.1f GB" "peak step memory" [expr { $peak_kb / 1048576.0 }]]

set channel [open $summary w]
foreach line $lines {
  puts $line
  puts $channel $line
}
foreach text $faults {
  puts "FAIL $text"
  puts $channel "FAIL $text"
}
if { [llength $faults] == 0 } {
  puts "PASS layout meets the release rule"
  puts $channel "PASS layout meets the release rule"
}
close $channel

exit [expr { [llength $faults] > 0 }]
