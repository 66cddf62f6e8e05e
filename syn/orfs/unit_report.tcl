source $::env(SCRIPTS_DIR)/load.tcl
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

# PORT-TO-PORT PATHS
# Worst path per pair of port buses, over both corners
set worst [dict create]
set paths [find_timing_paths -from [all_inputs -no_clocks] -to [all_outputs] -path_delay max \
  -group_path_count 100000 -endpoint_path_count 100000 -unique_paths_to_endpoint]
foreach path $paths {
  regsub {\[[0-9]+\]$} [get_full_name [get_property $path startpoint]] {} from
  regsub {\[[0-9]+\]$} [get_full_name [get_property $path endpoint]] {} to
  set slack [get_property $path slack]
  if { ![dict exists $worst "$from $to"] || $slack < [dict get $worst "$from $to"] } {
    dict set worst "$from $to" $slack
  }
}
puts "SECTION port paths"
puts "port paths [dict size $worst]"
dict for {pair slack} $worst {
  puts [format "%s -> %s %.3f" {*}$pair $slack]
}
