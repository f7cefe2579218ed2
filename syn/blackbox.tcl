# OpenSTA cannot parse a parameter list on a cell instance (STA-0171), so every
# parameter is removed from the black-box instances. The tile netlist that fills
# each black box is synthesized at the same MESH and has no parameters left.
foreach module $::env(SYNTH_BLACKBOXES) {
  set names {}
  foreach line [split [tee -q -s result.string dump =$module] "\n"] {
    if { [regexp {^\s*parameter\s+\\(\S+)} $line -> name] } {
      lappend names -unset $name
    }
  }
  if { [llength $names] > 0 } {
    setparam {*}$names t:$module
  }
}
