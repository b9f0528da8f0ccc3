# ============================================================================
# port_delays.tcl : port delay, client skew and reset path checks
# ============================================================================

# Delay bounds by port, from SDC text that write_sdc produced. OpenSTA writes
# one line without -min or -max when both bounds are equal, so such a line
# counts for both. A delay line that names no port in braces is returned as
# unparsed, because a source SDC with port variables cannot be read this way.
proc port_delay_bounds { sdc_text } {
  set bounds   [dict create]
  set unparsed {}
  foreach line [split [regsub -all {\\\n} $sdc_text " "] "\n"] {
    if { ![regexp {^\s*set_(input|output)_delay\s} $line] } {
      continue
    }
    if { ![regexp {^\s*set_(?:input|output)_delay\s+(-?[0-9.]+)\s} $line -> value] } {
      lappend unparsed $line
      continue
    }
    set found {}
    foreach bound {min max} {
      if { [regexp -- "\\s-${bound}(\\s|\$)" $line] } {
        lappend found $bound
      }
    }
    if { [llength $found] == 0 } {
      set found {min max}
    }
    set ports [regexp -all -inline {get_ports \{([^\}]+)\}} $line]
    if { [llength $ports] == 0 } {
      lappend unparsed $line
      continue
    }
    foreach {-> names} $ports {
      foreach port $names {
        foreach bound $found {
          dict set bounds $port $bound $value
        }
      }
    }
  }
  return [list $bounds $unparsed]
}

# Every input and output of the loaded design but the clock sources must have
# its own minimum and maximum delay, and every output a negative minimum
# delay. Returns the number of ports checked, the number that have both
# bounds and one fault text for each missing bound, positive output minimum
# or unparsed line.
proc port_delay_check { sdc_text } {
  lassign [port_delay_bounds $sdc_text] bounds unparsed
  set faults {}
  foreach line $unparsed {
    lappend faults "unparsed delay line: [string trim $line]"
  }

  set clock_ports {}
  foreach clock [all_clocks] {
    foreach source [get_property $clock sources] {
      lappend clock_ports [get_full_name $source]
    }
  }
  if { [llength $clock_ports] == 0 } {
    lappend faults "no clock source port found"
  }

  set checked      0
  set complete     0
  set late_outputs {}
  foreach port [concat [all_inputs] [all_outputs]] {
    set name [get_full_name $port]
    if { [lsearch -exact $clock_ports $name] >= 0 } {
      continue
    }
    incr checked
    set missing 0
    foreach bound {min max} {
      if { ![dict exists $bounds $name $bound] } {
        lappend faults "port $name has no $bound delay"
        incr missing
      }
    }
    if { $missing == 0 } {
      incr complete
    }
    if { [get_property $port direction] == "output" && [dict exists $bounds $name min]
         && [dict get $bounds $name min] >= 0 } {
      lappend late_outputs $name
    }
  }
  if { $checked == 0 } {
    lappend faults "no port found for the delay check"
  }
  if { [llength $late_outputs] > 0 } {
    set first [lindex $late_outputs 0]
    lappend faults "[llength $late_outputs] outputs with a minimum delay not below zero,\
                    $first with [dict get $bounds $first min] ps"
  }
  return [list $checked $complete $faults]
}

# ============================================================================
# 1687 client input skew
# ============================================================================

set client_input_names {ijtag_tck_i ijtag_reset_ni ijtag_select_i ijtag_capture_en_i ijtag_shift_en_i
                        ijtag_update_en_i ijtag_si_i}

# Half of the ASAP7 flop's smallest clock-to-output delay less its largest
# hold time at input slews up to 40 ps, by corner
set client_skew_limit {BC 8.0 WC 20.0}

# Bounds of set_max_delay and set_min_delay by start port, from SDC text that
# write_sdc produced
proc path_delay_bounds { sdc_text } {
  set bounds [dict create]
  foreach line [split [regsub -all {\\\n} $sdc_text " "] "\n"] {
    if { ![regexp {^\s*set_(max|min)_delay\s.*\s(-?[0-9.]+)\s*$} $line -> bound value] } {
      continue
    }
    if { ![regexp {\s-from\s+(.*)$} $line -> from] } {
      continue
    }
    foreach {-> port} [regexp -all -inline {get_ports \{([^\}]+)\}} $from] {
      dict set bounds $port $bound $value
    }
  }
  return $bounds
}

# Each client input must reach one first synchronizer flop of u_ijtag within
# its bounds, with no negative slack at any corner. The skew is counted to
# each flop's own clock, as the flop samples, between TCK and every other
# input in both directions. Returns report lines and fault texts.
proc client_skew_check { sdc_text corners } {
  set lines  {}
  set faults {}
  set ports  [get_ports -quiet $::client_input_names]
  if { [llength $ports] == 0 } {
    return [list [list "1687 client: no client inputs in this block"] {}]
  }
  if { [llength $ports] != [llength $::client_input_names] } {
    return [list {} [list "1687 client: only [llength $ports] of the seven client inputs found"]]
  }

  set bounds [path_delay_bounds $sdc_text]
  foreach port $::client_input_names {
    foreach bound {max min} {
      if { ![dict exists $bounds $port $bound] } {
        lappend faults "1687 client: no set_${bound}_delay from $port"
      }
    }
  }

  foreach corner $corners {
    set arrivals [dict create]
    set offsets  [dict create]
    foreach port $::client_input_names {
      set figures {}
      foreach bound {max min} {
        set path [find_timing_paths -from [get_ports $port] -path_delay $bound -scenes $corner]
        if { $path == "" } {
          lappend faults "1687 client: no $bound path from $port at $corner"
          continue
        }
        set end [get_full_name [get_property $path endpoint]]
        if { ![regexp {^\\?u_ijtag\.u_tck_edge\.u_sync\.[^/]*/D$} $end] } {
          lappend faults "1687 client: $port ends at $end, not at a first synchronizer flop"
          continue
        }
        set slack [get_property $path slack]
        if { $slack < 0 } {
          lappend faults [format "1687 client: %s bound from %s missed by %.1f ps at %s" \
                            $bound $port [expr { -$slack }] $corner]
        }
        dict set arrivals $port $bound [get_property [lindex [get_property $path points] end] arrival]
        lappend figures [format "%s %.1f ps (slack %.1f)" $bound [dict get $arrivals $port $bound] $slack]
        set clock [expr { 1e12 * [$path target_clk_delay] }]
      }

      # One clock arrival of the flop for both bounds, the hold check's
      if { [llength $figures] == 2 } {
        foreach bound {max min} {
          dict set offsets $port $bound [expr { [dict get $arrivals $port $bound] - $clock }]
        }
        lappend lines [format "%-28s %s, clock %.1f ps" "client $port $corner" [join $figures ", "] $clock]
      }
    }

    # TCK against each other input, late and early
    if { ![dict exists $offsets ijtag_tck_i max] || ![dict exists $offsets ijtag_tck_i min] } {
      continue
    }
    set skew ""
    foreach port [lrange $::client_input_names 1 end] {
      if { ![dict exists $offsets $port max] || ![dict exists $offsets $port min] } {
        continue
      }
      set late  [expr { [dict get $offsets ijtag_tck_i max] - [dict get $offsets $port min] }]
      set early [expr { [dict get $offsets $port max] - [dict get $offsets ijtag_tck_i min] }]
      set skew  [expr { $skew == "" ? max($late, $early) : max($skew, $late, $early) }]
    }
    if { $skew == "" } {
      continue
    }
    set limit [dict get $::client_skew_limit $corner]
    lappend lines [format "%-28s %.1f ps (limit %.1f ps)" "client skew $corner" $skew $limit]
    if { $skew > $limit } {
      lappend faults [format "1687 client: skew %.1f ps above %.1f ps at %s" $skew $limit $corner]
    }
  }
  return [list $lines $faults]
}

# ============================================================================
# Reset paths to the store macros
# ============================================================================

# Request, write-enable and address pins of every store macro
proc store_control_pins { } {
  set pins {}
  foreach cell [get_cells -quiet -filter "ref_name =~ fakeram*" *] {
    foreach pin [get_pins -of_objects $cell] {
      if { [regexp {/(ce_in|we_in|addr_in\[[0-9]+\])$} [get_full_name $pin]] } {
        lappend pins $pin
      }
    }
  }
  return $pins
}

# A falling rst_ni must not reach these pins through an asynchronous clear or
# preset, or it can change the address under a raised enable ahead of a clock
# edge. Paths that only gate an enable with rst_ni are allowed, because they
# can only drop the access. The arcs from preset and clear to the flop
# outputs are enabled for the search. Returns the number of macro pins, the
# number reached and a description of the worst path.
proc reset_store_check { } {
  set pins [store_control_pins]
  if { [llength $pins] == 0 } {
    return [list 0 0 ""]
  }
  set async_pins [all_registers -async_pins]
  if { [llength $async_pins] == 0 } {
    return [list [llength $pins] 0 ""]
  }
  set async_names [dict create]
  foreach pin $async_pins {
    dict set async_names [get_full_name $pin] 1
  }

  set enabled $::sta_preset_clear_arcs_enabled
  set ::sta_preset_clear_arcs_enabled 1
  set paths [find_timing_paths -from [get_ports rst_ni] -through $async_pins -to $pins \
               -path_delay max -group_path_count 100000 -endpoint_path_count 1 -sort_by_slack]
  set worst ""
  if { [llength $paths] > 0 } {
    set path [lindex $paths 0]
    set through ""
    foreach point [get_property $path points] {
      set name [get_full_name [get_property $point pin]]
      if { [dict exists $async_names $name] } {
        set through $name
      }
    }
    set worst [format "rst_ni through %s to %s, slack %.1f ps" $through \
                 [get_full_name [get_property $path endpoint]] [get_property $path slack]]
  }
  set ::sta_preset_clear_arcs_enabled $enabled
  return [list [llength $pins] [llength $paths] $worst]
}
