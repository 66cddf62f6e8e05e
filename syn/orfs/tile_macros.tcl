# SRAM PLACEMENT
# The schedule RAM sits on the bottom core edge mirrored and the weight RAM on the top
# core edge, so the address and data pins of both face the logic between them.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if { ![$master isBlock] } {
    continue
  }
  set name [$inst getName]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  set x [expr {round(($core_left + $core_right - $width) / 2.0 * 100.0) / 100.0}]
  if { [string match *sched_ram* $name] } {
    place_macro -macro_name $name -location [list $x $core_bottom] -orientation MX
  } elseif { [string match *wgt_ram* $name] } {
    place_macro -macro_name $name -location [list $x [expr {$core_top - $height}]] \
      -orientation R0
  } else {
    error "unexpected macro $name"
  }
}
