# SRAM PLACEMENT
# Macros are taken in name order and go alternately to the bottom core edge, mirrored, and
# to the top core edge, so their address and data pins face the logic between them. In the
# tile this puts the schedule RAM at the bottom and the weight RAM at the top.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]
set gap 20.0

set macros {}
foreach inst [$block getInsts] {
  if { [[$inst getMaster] isBlock] } {
    lappend macros [list [$inst getName] $inst]
  }
}
if { [llength $macros] == 0 } {
  error "no macro to place"
}

# ROWS
set rows {bottom {} top {}}
set index 0
foreach entry [lsort -index 0 $macros] {
  dict lappend rows [expr {$index % 2 == 0 ? "bottom" : "top"}] [lindex $entry 1]
  incr index
}

foreach edge {bottom top} {
  set insts [dict get $rows $edge]
  if { [llength $insts] == 0 } {
    continue
  }
  set row_width [expr {$gap * ([llength $insts] - 1)}]
  foreach inst $insts {
    set row_width [expr {$row_width + double([[$inst getMaster] getWidth]) / $dbu}]
  }
  set x [expr {($core_left + $core_right - $row_width) / 2.0}]
  foreach inst $insts {
    set width [expr {double([[$inst getMaster] getWidth]) / $dbu}]
    set height [expr {double([[$inst getMaster] getHeight]) / $dbu}]
    set x_snap [expr {round($x * 100.0) / 100.0}]
    if { $edge eq "bottom" } {
      place_macro -macro_name [$inst getName] -location [list $x_snap $core_bottom] -orientation MX
    } else {
      place_macro -macro_name [$inst getName] -location [list $x_snap [expr {$core_top - $height}]] \
        -orientation R0
    }
    set x [expr {$x + $width + $gap}]
  }
}
