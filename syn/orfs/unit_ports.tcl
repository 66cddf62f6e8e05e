source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] unit_paths.tcl]
load_design 1_synth.odb 1_synth.sdc

# The netlist has no wires yet, so the delays are those of the cells at the slow corner.
set unit $::env(DESIGN_NAME)
set paths [port_paths slow]
set single 0
dict for {pair path} $paths {
  lassign $pair from to
  lassign $path delay slack cycles
  if { $cycles == 1 } {
    incr single
    set note "one cycle"
  } else {
    set note "$cycles cycles in the SDC"
  }
  puts [format "ports %s: %s -> %s %.3f ns, %s" $unit $from $to $delay $note]
}
puts "ports $unit: port-to-port paths between [dict size $paths] pairs of buses, $single in one cycle"
if { $single > 0 } {
  exit 1
}
