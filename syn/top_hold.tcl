# =============================================================================
# top_hold.tcl : fast-corner hold of the unit links of an assembled top
# =============================================================================

foreach name {hold_budget latency_floor} {
  if {![info exists ::$name]} {
    fail "the constraints set no $name"
  }
}
if {$failures} {
  return
}
set budget $::hold_budget
set floor  $::latency_floor
set shown  $::env(EU_WORST_PATHS)

# -----------------------------------------------------------------------------
# Unit clock latencies
# -----------------------------------------------------------------------------
# The netlists carry no clock tree, so the sinks of each unit get the range of
# its own layout. A unit without a layout at its parameters gets the floor
# that the constraints assume for every unit.
array set latency {}
foreach {path early late} $::env(EU_LATENCY) {
  set latency($path) [list $early $late]
}
foreach pin $registers {
  lappend sinks([unit_of_pin [get_full_name $pin]]) $pin
}
foreach path [lsort [array names unit_of]] {
  if {[info exists latency($path)]} {
    lassign $latency($path) early late
    set source layout
  } else {
    lassign [list $floor $floor] early late
    set source floor
  }
  if {![info exists sinks($path)]} {
    puts [format "latency %s %s %s %.1f %.1f sinks 0" $path $unit_of($path) $source $early $late]
    continue
  }
  set_clock_latency -min $early $sinks($path)
  set_clock_latency -max $late $sinks($path)
  puts [format "latency %s %s %s %.1f %.1f sinks %d" $path $unit_of($path) $source $early $late \
    [llength $sinks($path)]]
}
elapsed latency

# -----------------------------------------------------------------------------
# Unit inputs
# -----------------------------------------------------------------------------
# Every unit met hold out of context with an input that changes hold_budget
# after the edge at its clock pin, so each input pin of a unit must see its
# earliest change no sooner. The top has no wire, so the first cell inside the
# unit sees the change when the driver does. A shortfall here is a shortfall
# of the top hold slack, while a margin is what the top clock may lose between
# the two clock pins.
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
  set loads [get_fanout -from $pin -flat -pin_levels 1]
  if {[llength $loads] == 0} {
    incr untimed
    continue
  }
  set load [lindex $loads 0]
  set arrival [expr {min([get_property $load arrival_min_rise], [get_property $load arrival_min_fall])}]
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
puts [format "holdworst %.1f budget %.1f floor %.1f" $worst $budget $floor]
puts [format "holdfailing %d pins %d ports %d untimed %d" [expr {$failing + $port_failing}] \
  [llength $links] [llength $ports] $untimed]
elapsed totals
