# Macro floorplan: rows from the lower left corner of the core

# Every macro keeps the orientation of its LEF (R0), so its pins on the left
# edge face a channel of its own. Rows start on a multiple of 2.16 um, which
# puts the pins on the M4 tracks and the macro on the rows.
set channel 8.0
set row_step 2.16
set site_step 0.054

set block [ord::get_db_block]
set dbu [expr {double([$block getDbUnitsPerMicron])}]
set core [$block getCoreArea]
set left [expr {[$core xMin] / $dbu}]
set right [expr {[$core xMax] / $dbu}]
set bottom [expr {ceil([$core yMin] / $dbu / $row_step) * $row_step}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

set x [expr {$left + $channel}]
set y $bottom
set tech [[$block getDataBase] getTech]
set m5 [$tech findLayer M5]
set row_height 0.0
foreach entry [lsort -index 0 $macros] {
  set inst [lindex $entry 1]
  set width [expr {[[$inst getMaster] getWidth] / $dbu}]
  set height [expr {[[$inst getMaster] getHeight] / $dbu}]
  if {$x + $width > $right && $row_height > 0} {
    set x [expr {$left + $channel}]
    set y [expr {ceil(($y + $row_height + $channel) / $row_step) * $row_step}]
    set row_height 0.0
  }
  set x [expr {$left + ceil(($x - $left) / $site_step) * $site_step}]
  place_macro -macro_name [$inst getName] -location [list $x $y] -orientation R0

  # Keep M5 off the pin column, so the pins are reached on M4 from the
  # channel. Vias dropped from M5 left wires between the pins and the M4
  # blockage inside the macro, too close to both.
  odb::dbObstruction_create $block $m5 \
    [expr {round(($x - 0.1) * $dbu)}] [expr {round($y * $dbu)}] \
    [expr {round(($x + 0.2) * $dbu)}] [expr {round(($y + $height) * $dbu)}]

  set x [expr {$x + $width + $channel}]
  set row_height [expr {max($row_height, $height)}]
}
