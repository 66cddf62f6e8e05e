source $::env(SCRIPTS_DIR)/load.tcl
load_design 6_final.odb 6_final.sdc
set spef $::env(RESULTS_DIR)/6_final.spef
if { ![file exists $spef] } {
  error "no extracted parasitics at $spef"
}
read_spef $spef

# WORST SETUP PATH TO A FLIP-FLOP
# A path into a latch borrows time and reports a slack of zero, so in a unit with latch
# tables the unit report cannot show how much room the flip-flops keep.
foreach corner $::env(CORNERS) {
  set paths [find_timing_paths -path_delay max -scenes $corner -to [all_registers -edge_triggered -data_pins]]
  if { [llength $paths] != 1 } {
    error "no path to a flip-flop at the $corner corner"
  }
  set path [lindex $paths 0]
  puts [format "flop setup %s %.3f %s" $corner [get_property $path slack] \
          [get_full_name [get_property $path endpoint]]]
}
