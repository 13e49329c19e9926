# Macros in a row under the top edge of the core, all in R0 with their pins on
# the left and a wide gap between them. The macro placer had put a flipped
# macro of the reorder buffer 1 um from its neighbour, and the detailed router
# could not close beside its pins.
#
# Each left edge is also put halfway between two M5 tracks. Where a track ran
# through the pin column, the router dropped every pin's via from that one
# track and left shorts on it.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set gap 16.0
set m5_offset 0.012
set m5_pitch 0.048
set core_left [expr {double([$core xMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set row_top [expr {double([$core yMax]) / $dbu - 4.0}]

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}

proc between_tracks {x} {
  global m5_offset m5_pitch
  set track [expr {ceil(($x - $m5_offset) / $m5_pitch)}]
  return [expr {$m5_offset + ($track + 0.5) * $m5_pitch - 0.012}]
}

set x [between_tracks [expr {$core_left + $gap}]]
set row_height 0.0
foreach entry [lsort -dictionary -index 0 $macros] {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [expr {double([$master getWidth]) / $dbu}]
  set height [expr {double([$master getHeight]) / $dbu}]
  if {$x + $width > $core_right - $gap} {
    set x [between_tracks [expr {$core_left + $gap}]]
    set row_top [expr {$row_top - $row_height - $gap}]
    set row_height 0.0
  }
  place_macro -macro_name $name -location [list $x [expr {$row_top - $height}]] -orientation R0
  set x [between_tracks [expr {$x + $width + $gap}]]
  set row_height [expr {max($row_height, $height)}]
}
