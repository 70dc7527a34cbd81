# =============================================================================
# boxes.tcl : constant tables to logic and bare black-box cells
# =============================================================================

source [file join [file dirname [info script]] rom.tcl]

# A black box carries the parameters of its module on every cell, which the
# OpenSTA netlist reader does not take, so they are cleared here
foreach box $::env(SYNTH_BLACKBOXES) {
  set dump $::env(OBJECTS_DIR)/$box.cells
  tee -q -o $dump dump t:$box
  set handle [open $dump]
  set cells [read $handle]
  close $handle
  foreach {line name} [regexp -all -inline -line {^\s+parameter (?:signed |real )?\\(\S+)} $cells] {
    setparam -unset $name t:$box
  }
}
