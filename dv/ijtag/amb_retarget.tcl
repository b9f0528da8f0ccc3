# ============================================================================
# amb_retarget.tcl : PDL retargeting to the testbench network
# ============================================================================
#
# tclsh amb_retarget.tcl ICL PDL STATE SCRIPT OPS BEFORE AFTER
#
# The network is a plain segment of BEFORE bits, the client as instance
# "client" and a plain segment of AFTER bits, from scan input to scan output.
# The network is simulated bit by bit with x for unknown values. STATE keeps
# that simulation between runs.

lassign $argv icl_file pdl_file state_file script_file ops_file before_bits after_bits

# ============================================================================
# ICL
# ============================================================================

proc read_text {name} {
  set channel [open $name]
  set text [read $channel]
  close $channel
  return $text
}

set icl [regsub -all {//[^\n]*} [read_text $icl_file] ""]

foreach {- name high low body} [regexp -all -inline {ScanRegister\s+(\w+)\[(\d+):(\d+)\]\s*\{([^\}]*)\}} $icl] {
  set width($name) [expr {$high - $low + 1}]
  regexp {ScanInSource\s+([\w\[\]]+)} $body - source($name)
}
foreach {- name select body} [regexp -all -inline {ScanMux\s+(\w+)\s+SelectedBy\s+(\w+)\s*\{([^\}]*)\}} $icl] {
  set mux_select($name) $select
  foreach {- value input} [regexp -all -inline {1'b(\d)\s*:\s*([\w\[\]]+)} $body] {
    set mux_input($name,$value) $input
  }
}
foreach {- name high low target range} [regexp -all -inline {Alias\s+(\w+)\[(\d+):(\d+)\]\s*=\s*(\w+)\[([\d:]+)\]} $icl] {
  set alias($name) [list $target [lindex [split $range :] end]]
  set width($name) [expr {$high - $low + 1}]
}
regexp {ScanOutPort\s+\w+\s*\{\s*Source\s+(\w+)} $icl - scan_out_source

# Client cells from scan input to scan output, register bits from the top
proc client_path {} {
  global source mux_select mux_input width sib_state scan_out_source
  set path {}
  set node $scan_out_source
  while {$node ne "ijtag_si_i"} {
    regsub {\[\d+\]$} $node "" node
    if {[info exists mux_select($node)]} {
      set node $mux_input($node,$sib_state)
      continue
    }
    for {set bit 0} {$bit < $width($node)} {incr bit} {
      set path [linsert $path 0 [list $node $bit]]
    }
    set node $source($node)
  }
  return $path
}

# ============================================================================
# Network state
# ============================================================================

set sib_state    0
set capture_seen 0
set scan_seen    0
set random_state 1
set command_image [lrepeat 50 0]
array set cell {}
array set sticky {}

proc reset_client {} {
  global sib_state capture_seen scan_seen command_image cell sticky width
  set sib_state 0
  set capture_seen 0
  set scan_seen 0
  set command_image [lrepeat 50 0]
  foreach name {sib command} {
    for {set bit 0} {$bit < $width($name)} {incr bit} {
      set cell($name,$bit) 0
      set sticky($name,$bit) 0
    }
  }
}

proc reset_network {} {
  global cell before_bits after_bits
  reset_client
  for {set n 0} {$n < $before_bits} {incr n} { set cell(before,$n) 0 }
  for {set n 0} {$n < $after_bits} {incr n} { set cell(after,$n) 0 }
}

if {[file exists $state_file]} {
  source $state_file
} else {
  reset_network
  for {set bit 0} {$bit < 32} {incr bit} { set cell(status,$bit) x }
}

proc random_bit {} {
  global random_state
  set random_state [expr {($random_state * 1103515245 + 12345) & 0x7fffffff}]
  return [expr {($random_state >> 16) & 1}]
}

# Cells of the whole network from scan input to scan output
proc network_path {} {
  global before_bits after_bits
  set path {}
  for {set n [expr {$before_bits - 1}]} {$n >= 0} {incr n -1} { lappend path [list before $n] }
  lappend path {*}[client_path]
  for {set n [expr {$after_bits - 1}]} {$n >= 0} {incr n -1} { lappend path [list after $n] }
  return $path
}

# ============================================================================
# PDL commands
# ============================================================================

array set pending_write {}
array set pending_read {}
set poll_next  0
set label      top
set ops        {}

# Register bits of a register or alias name, bit 0 first
proc bits_of {name} {
  global alias width
  if {[info exists alias($name)]} {
    lassign $alias($name) target low
    set list {}
    for {set bit 0} {$bit < $width($name)} {incr bit} { lappend list [list $target [expr {$low + $bit}]] }
    return $list
  }
  set list {}
  for {set bit 0} {$bit < $width($name)} {incr bit} { lappend list [list $name $bit] }
  return $list
}

proc value_bits {name value} {
  set result {}
  foreach target [bits_of $name] {
    lappend result $target [expr {$value & 1}]
    set value [expr {$value >> 1}]
  }
  return $result
}

proc iWrite {name value} {
  global pending_write
  foreach {target bit} [value_bits $name $value] { set pending_write([join $target ,]) $bit }
}

proc iRead {name value} {
  global pending_read
  foreach {target bit} [value_bits $name $value] { set pending_read([join $target ,]) $bit }
}

proc iRunLoop {count args} { global ops; lappend ops "idle $count" }
proc iNote {args} { global ops; lappend ops "note [join $args]" }

# Offline the result of a read cannot steer a procedure. The last scan is
# made again as a poll, which the testbench repeats until it matches, and no
# miscompare is reported. A poll shifts the neighbours' own bits back in and
# expects no command result, so that every repeat expects the same bits.
proc iGetMiscompares {args} {
  global snapshot
  foreach {name value} $snapshot {
    if {[regsub {@$} $name "" name]} {
      global $name
      array unset $name
      array set $name $value
    } else {
      global $name
      set $name $value
    }
  }
  iApply -poll 1
  return ""
}

proc iProcsForModule {module} {}

proc iProc {name arguments body} { proc pdl_$name $arguments $body }

proc iCall {name args} {
  global label
  regsub {^client\.} $name "" name
  set outer $label
  set label $name
  pdl_$name {*}$args
  set label $outer
}

# Scan with a retargeter's choice of steps. -reset ijtag or rst with -from
# and -to holds that reset over those shift steps.
proc iApply {args} {
  global pending_write pending_read sticky cell sib_state capture_seen scan_seen command_image
  global ops label width
  global snapshot
  array set option {-capture 1 -shift -1 -update 1 -reset none -from 0 -to 0 -poll 0}
  array set option $args

  # A register outside the closed segment opens it in a scan of its own
  if {!$sib_state} {
    foreach key [concat [array names pending_write] [array names pending_read]] {
      if {![string match sib,* $key]} {
        set saved_write [array get pending_write]
        set saved_read [array get pending_read]
        array unset pending_write
        array unset pending_read
        set pending_write(sib,0) 1
        iApply
        array set pending_write $saved_write
        array set pending_read $saved_read
        break
      }
    }
  }
  set opened $sib_state
  set snapshot {}
  foreach name {sib_state capture_seen scan_seen command_image random_state ops label} {
    global $name
    lappend snapshot $name [set $name]
  }
  foreach name {cell sticky pending_write pending_read} {
    lappend snapshot $name@ [array get $name]
  }

  # Capture
  if {$option(-capture)} {
    set cell(sib,0) $sib_state
    if {$sib_state} {
      for {set bit 0} {$bit < 50} {incr bit} {
        set cell(command,$bit) [expr {$option(-poll) ? "x" : [lindex $command_image $bit]}]
      }
      for {set bit 0} {$bit < 32} {incr bit} { set cell(status,$bit) x }
      foreach key [array names pending_read] { set cell($key) $pending_read($key) }
    }
    set capture_seen 1
  }

  # Bits that leave the client hold the written or earlier values
  set path [network_path]
  set length [llength $path]
  if {$option(-shift) < 0} { set option(-shift) $length }
  foreach target $path { lappend final [random_bit] }
  foreach target $path {
    set key [join $target ,]
    if {[info exists pending_write($key)]} {
      set sticky($key) $pending_write($key)
    }
  }
  for {set p 0} {$p < $length} {incr p} {
    set key [join [lindex $path $p] ,]
    if {[info exists sticky($key)]} { lset final $p $sticky($key) }
    if {$option(-poll) && [lindex [split $key ,] 0] in {before after}} { lset final $p $cell($key) }
  }
  set in_bits {}
  set out_bits {}
  for {set step 0} {$step < $option(-shift)} {incr step} {
    set p [expr {$length - 1 - $step}]
    lappend in_bits [expr {$p >= 0 ? [lindex $final $p] : [random_bit]}]
  }

  # Shift
  for {set step 0} {$step < $option(-shift)} {incr step} {
    set path [network_path]
    set length [llength $path]
    lappend out_bits $cell([join [lindex $path end] ,])
    set held [expr {$option(-reset) ne "none" && $step >= $option(-from) && $step < $option(-to)}]
    if {$held && $option(-reset) eq "ijtag"} {
      reset_network
      continue
    }
    set carry [lindex $in_bits $step]
    foreach target $path {
      set key [join $target ,]
      set client [expr {[lindex $target 0] ni {before after}}]
      if {$held && $client} {
        set carry 0
        continue
      }
      set next $cell($key)
      set cell($key) $carry
      set carry $next
    }
    if {$held} { reset_client }
  }

  # An update needs a capture and then a shift since the last update
  if {$capture_seen && $option(-shift) > 0} { set scan_seen 1 }

  # Update
  if {$option(-update) && $scan_seen} {
    if {$sib_state} {
      set write $cell(command,48)
      set command_image [lrepeat 50 x]
      for {set bit 32} {$bit < 49} {incr bit} { lset command_image $bit $cell(command,$bit) }
      if {$write eq "1"} {
        for {set bit 0} {$bit < 32} {incr bit} { lset command_image $bit 0 }
      }
    }
    if {$cell(sib,0) eq "x"} { error "$label: the SIB update takes an unknown bit" }
    set sib_state $cell(sib,0)
  }
  if {$option(-update)} {
    set capture_seen 0
    set scan_seen 0
  }

  # A reset just after the update leaves the command to complete unseen
  if {$option(-reset) ne "none" && $option(-from) < 0} {
    if {$option(-reset) eq "ijtag"} { reset_network } else { reset_client }
  }

  lappend ops [join [list scan $label $option(-poll) $option(-capture) $option(-shift) \
    $option(-update) $opened $option(-reset) $option(-from) $option(-to) \
    [join [linsert $in_bits 0 -] ""] [join [linsert $out_bits 0 -] ""] $sib_state]]
  array unset pending_write
  array unset pending_read
}

# Network reset between scans, ijtag or rst
proc iReset {{kind ijtag}} {
  global ops
  if {$kind eq "ijtag"} { reset_network } else { reset_client }
  lappend ops "reset $kind"
}

# ============================================================================
# Run
# ============================================================================

source $pdl_file
source $script_file

set channel [open $ops_file w]
foreach op $ops { puts $channel $op }
close $channel

set channel [open $state_file w]
foreach name {sib_state capture_seen scan_seen random_state command_image} {
  puts $channel [list set $name [set $name]]
}
puts $channel [list array set cell [array get cell]]
puts $channel [list array set sticky [array get sticky]]
close $channel
