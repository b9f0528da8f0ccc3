# ============================================================================
# port_delays.tcl : minimum and maximum delay check on the ports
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
          dict set bounds $port $bound 1
        }
      }
    }
  }
  return [list $bounds $unparsed]
}

# Every input and output of the loaded design but the clock sources must have
# its own minimum and maximum delay. Returns the number of ports checked, the
# number that have both bounds and one fault text for each missing bound or
# unparsed line.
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

  set checked  0
  set complete 0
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
  }
  if { $checked == 0 } {
    lappend faults "no port found for the delay check"
  }
  return [list $checked $complete $faults]
}
