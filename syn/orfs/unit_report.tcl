source $::env(SCRIPTS_DIR)/load.tcl
source [file join [file dirname [info script]] unit_paths.tcl]
load_design 6_final.odb 6_final.sdc

# The flow extracts the routed parasitics in its final step, and timing without them would
# be an estimate, so a missing file stops the report.
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics at $spef"
}
read_spef $spef

# TIMING PER CORNER
foreach corner $::env(CORNERS) {
  puts "SECTION setup $corner"
  report_checks -path_delay max -scenes $corner -format full -digits 3
  puts "SECTION hold $corner"
  report_checks -path_delay min -scenes $corner -format full -digits 3
}

# UNROUTED NETS
# A signal net with two or more terminals and no wire in the routed database
set unrouted 0
foreach net [[ord::get_db_block] getNets] {
  if { [$net isSpecial] || [$net getSigType] in {POWER GROUND} } {
    continue
  }
  set terminals [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if { $terminals > 1 && [$net getWire] eq "NULL" } {
    incr unrouted
  }
}
puts "SECTION routing"
puts "unrouted nets $unrouted"

# OUTPUT ARRIVAL
# The required arrival comes from the path, so it is the limit that the SDC sets for the
# port, a cycle later for the memory write data.
set arrivals [output_arrivals slow]
puts "SECTION output arrival"
puts "outputs [dict size $arrivals]"
dict for {bus times} $arrivals {
  puts [format "%s arrival %.3f required %.3f" $bus {*}$times]
}

# PORT-TO-PORT PATHS
set paths [port_paths slow]
puts "SECTION port paths"
puts "port paths [dict size $paths]"
dict for {pair path} $paths {
  puts [format "%s -> %s delay %.3f slack %.3f cycles %d" {*}$pair {*}$path]
}
