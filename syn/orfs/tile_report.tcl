source $::env(SCRIPTS_DIR)/load.tcl

set stage [expr {[info exists ::env(TILE_STAGE)] ? $::env(TILE_STAGE) : "3_place"}]
set sdc [expr {[info exists ::env(TILE_SDC)] ? $::env(TILE_SDC) : "$stage.sdc"}]
load_design $stage.odb $sdc

if { [string match 5_* $stage] } {
  # Guides read from file carry no parasitics, so the global route is run again.
  source $::env(FASTROUTE_TCL)
  global_route
  estimate_parasitics -global_routing
} else {
  estimate_parasitics -placement
}

# AREA BY MODULE
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set tmr_paths {}
foreach mod_inst [$block getModInsts] {
  if { [string match rp_tmr_reg* [[$mod_inst getMaster] getName]] } {
    lappend tmr_paths "[$mod_inst getHierarchicalName]/"
  }
}

array set area {}
set tmr_flops {0 0 1 0 2 0}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  set cell_area [expr {double([$master getWidth]) * [$master getHeight] / $dbu / $dbu}]
  set name [$inst getName]
  if { [$master isBlock] } {
    set group sram_macros
  } else {
    set group top
    foreach prefix {u_ctrl u_mem u_switch u_compute} {
      if { [string match $prefix/* $name] } {
        set group $prefix
      }
    }
    foreach path $tmr_paths {
      if { [string match $path* $name] } {
        set group rp_tmr_reg
        if { [$master isSequential] && [regexp {copy([012])_r} $name -> copy] } {
          dict incr tmr_flops $copy
        }
      }
    }
  }
  if { ![info exists area($group)] } {
    set area($group) 0.0
  }
  set area($group) [expr {$area($group) + $cell_area}]
}

set standard_cells 0.0
puts "\nArea by group (um^2), stage $stage"
foreach group {u_ctrl u_mem u_switch u_compute rp_tmr_reg top sram_macros} {
  set value [expr {[info exists area($group)] ? $area($group) : 0.0}]
  puts [format "  %-12s %12.1f" $group $value]
  if { $group ne "sram_macros" } {
    set standard_cells [expr {$standard_cells + $value}]
  }
}
puts [format "  %-12s %12.1f" standard_cells $standard_cells]
puts "rp_tmr_reg instances [llength $tmr_paths], flops per copy $tmr_flops"

# TIMING
foreach corner {slow fast} {
  puts "\nCorner $corner"
  report_checks -path_delay max -scenes $corner -format end -digits 3
  report_checks -path_delay min -scenes $corner -format end -digits 3
}
report_tns -max -digits 3
report_tns -min -digits 3
report_check_types -max_slew -max_capacitance -violators
report_checks -path_delay max -scenes slow -fields {fanout cap slew} -format full_clock_expanded \
  -digits 3
report_checks -path_delay min -scenes fast -format full_clock_expanded -digits 3
report_checks -path_delay max -scenes slow -from [get_ports i_rst_n] -format end -digits 3
