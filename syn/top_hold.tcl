# =============================================================================
# top_hold.tcl : fast-corner hold of the unit links of an assembled top
# =============================================================================

if {![info exists ::hold_budget]} {
  fail "the constraints set no hold_budget"
  return
}
set budget $::hold_budget
set shown  $::env(EU_WORST_PATHS)

# -----------------------------------------------------------------------------
# Unit clock latencies
# -----------------------------------------------------------------------------
# Every unit is laid out with its port delays counted from its earliest sink,
# and the top clock tree brings the earliest sinks of all units to one time,
# so the ideal clock of the netlists is the earliest launch of every unit.
# The clock latencies of the layout of each unit at its parameters are
# listed, the reference sink's being the insertion delay that the top tree
# balances.
array set latency {}
foreach {path early late reference} $::env(EU_LATENCY) {
  set latency($path) [list $early $late $reference]
}
foreach pin $registers {
  incr sinks([unit_of_pin [get_full_name $pin]])
}
foreach path [lsort [array names unit_of]] {
  if {[info exists latency($path)]} {
    lassign $latency($path) early late reference
    set source layout
  } else {
    lassign {0 0 0} early late reference
    set source none
  }
  set count [expr {[info exists sinks($path)] ? $sinks($path) : 0}]
  puts [format "latency %s %s %s %.1f %.1f %.1f sinks %d" $path $unit_of($path) $source $early $late \
    $reference $count]
}
elapsed latency

# -----------------------------------------------------------------------------
# Unit inputs
# -----------------------------------------------------------------------------
# Every unit met hold out of context with an input that changes hold_budget
# after the edge at its earliest sink, so each input pin of a unit must see
# its earliest change no sooner. The top has no wire, so the first cell inside
# the unit sees the change when the driver does. A shortfall here is a
# shortfall of the top hold slack, while a margin is the skew that the top
# clock may have between the earliest sinks of the two units.
set pins {}
foreach cell [concat $unit_cells $boxed] {
  foreach pin [get_pins -of_objects $cell -filter "direction == input"] {
    if {[lindex [split [get_full_name $pin] /] end] ne "clk"} {
      lappend pins $pin
    }
  }
}
set links {}
set untimed 0
foreach pin $pins {
  # One pin level of fanout also holds the outputs of the load cells, whose
  # arrival is a cell later or comes from another input, so only the load
  # inputs are read
  set arrival 1e30
  foreach load [get_fanout -from $pin -flat -pin_levels 1] {
    if {[get_property $load direction] ne "input"} {
      continue
    }
    set arrival [expr {min($arrival, [get_property $load arrival_min_rise],
                           [get_property $load arrival_min_fall])}]
  }
  if {$arrival > 1e20} {
    incr untimed
    continue
  }
  lappend links [list [expr {$arrival - $budget}] [get_full_name $pin] $pin]
}
set links [lsort -real -index 0 $links]
set failing 0
foreach link $links {
  if {[lindex $link 0] < 0} {
    incr failing
  }
  lassign $link slack name pin
  set head [lindex [split $name /] 0]
  if {![info exists unit_worst($head)] || $slack < $unit_worst($head)} {
    set unit_worst($head) $slack
    set unit_pin($head) $name
    set unit_object($head) $pin
  }
  incr unit_count($head)
}
# Start of the worst hold path through a unit input pin
proc link_start {pin} {
  set ends [find_timing_paths -path_delay min -through $pin -group_path_count 1]
  if {[llength $ends] == 0} {
    return port
  }
  return [get_full_name [get_property [lindex $ends 0] startpoint]]
}

foreach head [lsort [array names unit_worst]] {
  set start [link_start $unit_object($head)]
  puts [format "holdunit %.1f  %s  pins %d  %s -> %s  %s" $unit_worst($head) $head \
    $unit_count($head) [unit_of_pin $start] $start $unit_pin($head)]
}

# The worst pin of each unit that a register of another unit drives, looked
# for among the unit's earliest 200 pins
foreach link $links {
  lappend unit_links([lindex [split [lindex $link 1] /] 0]) $link
}
foreach head [lsort [array names unit_links]] {
  foreach link [lrange $unit_links($head) 0 199] {
    lassign $link slack name pin
    set start [link_start $pin]
    set source [unit_of_pin $start]
    if {$source ne "port" && $source ne $head} {
      puts [format "holdcross %.1f  %s -> %s  %s -> %s" $slack $source $head $start $name]
      break
    }
  }
}

foreach link [lrange $links 0 [expr {$shown - 1}]] {
  lassign $link slack name pin
  set start [link_start $pin]
  puts [format "holdlink %.1f  %s -> %s  %s -> %s" $slack [unit_of_pin $start] \
    [unit_of_pin $name] $start $name]
}
elapsed links

# -----------------------------------------------------------------------------
# Top outputs
# -----------------------------------------------------------------------------
set ports [records [find_timing_paths -path_delay min -to [all_outputs] -group_path_count 1000000 \
  -endpoint_path_count 1]]
set ports [lsort -real -index 0 $ports]
set port_failing 0
foreach record $ports {
  if {[lindex $record 0] < 0} {
    incr port_failing
  }
}
foreach record [lrange $ports 0 [expr {$shown - 1}]] {
  print_path holdport $record
}
elapsed outputs

# -----------------------------------------------------------------------------
# Totals
# -----------------------------------------------------------------------------
set worst {}
foreach record [concat [lrange $links 0 0] [lrange $ports 0 0]] {
  if {$worst eq {} || [lindex $record 0] < $worst} {
    set worst [lindex $record 0]
  }
}
if {$worst eq {}} {
  fail "no timed hold path"
  return
}
puts [format "holdworst %.1f budget %.1f" $worst $budget]
puts [format "holdfailing %d pins %d ports %d untimed %d" [expr {$failing + $port_failing}] \
  [llength $links] [llength $ports] $untimed]
elapsed totals
