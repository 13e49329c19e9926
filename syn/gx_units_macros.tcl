# Macro rows of the units with register files
#
# Every signal pin of the register files sits on M4 at the left edge, so all
# macros stay in R0 with a channel on that side. Rows are sized from the
# macros found, so a RAM that grows or gains tiles needs no new coordinates.
# We place them here because the macro placer had put flipped macros 1 um from
# a neighbour, and the router could not close beside their pins.
set block [ord::get_db_block]
set tech [ord::get_db_tech]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {double([$core xMin]) / $dbu}]
set core_bottom [expr {double([$core yMin]) / $dbu}]
set core_right [expr {double([$core xMax]) / $dbu}]
set core_top [expr {double([$core yMax]) / $dbu}]

# Channel beside each pin column, space between rows and to the core edge
set channel 12.0
set row_gap 12.0
set edge 4.0

# The core grid's M5 straps repeat every 5.4 um, centred 0.3 um inside the
# core edge. We put each pin column midway between two strap pairs so that no
# strap and none of its vias to the macro's supply bars come near the pins.
set strap_pitch 5.4
set strap_phase 3.1

proc microns {value} {
  global dbu
  return [expr {double($value) / $dbu}]
}

proc track_grid {layer_name axis} {
  global block tech
  set grid [$block findTrackGrid [$tech findLayer $layer_name]]
  set coords [expr {$axis eq "x" ? [$grid getGridX] : [$grid getGridY]}]
  return [list [microns [lindex $coords 0]] [microns [expr {[lindex $coords 1] - [lindex $coords 0]}]]]
}

proc snap_up {value offset pitch} {
  return [expr {$offset + ceil(($value - $offset) / $pitch - 1e-6) * $pitch}]
}

# Signal pin and supply bar shapes of a master on one layer
proc pin_boxes {master layer_name signal} {
  set boxes {}
  foreach mterm [$master getMTerms] {
    set supply [expr {[$mterm getSigType] in {POWER GROUND}}]
    if {$supply == $signal} {
      continue
    }
    foreach mpin [$mterm getMPins] {
      foreach box [$mpin getGeometry] {
        if {[$box getTechLayer] ne "NULL" && [[$box getTechLayer] getName] eq $layer_name} {
          lappend boxes [list [microns [$box xMin]] [microns [$box yMin]] \
            [microns [$box xMax]] [microns [$box yMax]]]
        }
      }
    }
  }
  return $boxes
}

set macros {}
foreach inst [$block getInsts] {
  if {[[$inst getMaster] isBlock]} {
    lappend macros [list [$inst getName] $inst]
  }
}
set macros [lsort -dictionary -index 0 $macros]

lassign [track_grid M4 y] m4_offset m4_pitch
lassign [track_grid M5 x] m5_offset m5_pitch

# Rows, alternately under the top edge and over the bottom edge
set top_used $edge
set bottom_used $edge
set row_index 0
set row {}
set placements {}

proc close_row {} {
  global row row_index top_used bottom_used row_gap placements core_top core_bottom
  if {[llength $row] == 0} {
    return
  }
  set height 0.0
  foreach entry $row {
    set height [expr {max($height, [lindex $entry 3])}]
  }
  foreach entry $row {
    lassign $entry name x width entry_height pin_y
    if {$row_index % 2 == 0} {
      set y [expr {$core_top - $top_used - $entry_height}]
    } else {
      set y [expr {$core_bottom + $bottom_used}]
    }
    lappend placements [list $name $x $y $pin_y]
  }
  if {$row_index % 2 == 0} {
    set top_used [expr {$top_used + $height + $row_gap}]
  } else {
    set bottom_used [expr {$bottom_used + $height + $row_gap}]
  }
  incr row_index
  set row {}
}

# Each pin column lies midway between two M5 tracks. Where a track ran through
# the column, the router dropped every pin's via on that one track and left
# shorts.
proc column_x {from pin_x} {
  global core_left strap_pitch strap_phase m5_offset m5_pitch
  set x [snap_up [expr {$from + $pin_x}] [expr {$core_left + $strap_phase}] $strap_pitch]
  set x [snap_up $x [expr {$m5_offset + $m5_pitch / 2.0}] $m5_pitch]
  return [expr {$x - $pin_x}]
}

set x_next ""
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set width [microns [$master getWidth]]
  set height [microns [$master getHeight]]
  set pins [pin_boxes $master M4 1]
  if {[llength $pins] == 0} {
    error "macro $name has no signal pin on M4"
  }
  set pin_left [lindex [lsort -real -index 0 $pins] 0 0]
  set pin_right [lindex [lsort -real -index 2 $pins] end 2]
  if {$pin_left > 0.0 || $pin_right > 0.5} {
    error "macro $name has signal pins away from its left edge"
  }
  set pin_x [expr {($pin_left + $pin_right) / 2.0}]
  set lowest [lindex [lsort -real -index 1 $pins] 0]
  set pin_y [expr {([lindex $lowest 1] + [lindex $lowest 3]) / 2.0}]

  if {$x_next eq ""} {
    set x_next [column_x [expr {$core_left + $channel}] $pin_x]
  }
  if {$x_next + $width > $core_right - $edge} {
    close_row
    set x_next [column_x [expr {$core_left + $channel}] $pin_x]
  }
  lappend row [list $name $x_next $width $height $pin_y]
  set x_next [column_x [expr {$x_next + $width + $channel}] $pin_x]
}
close_row

if {$top_used + $bottom_used - $row_gap > $core_top - $core_bottom} {
  error "[llength $macros] macros need [expr {$top_used + $bottom_used}] um of a core\
    [expr {$core_top - $core_bottom}] um high"
}

# Pins on M4 tracks
foreach placement $placements {
  lassign $placement name x y pin_y
  set y [expr {[snap_up [expr {$y + $pin_y}] $m4_offset $m4_pitch] - $pin_y}]
  place_macro -macro_name $name -location [list $x $y] -orientation R0 -exact
}

# A pin level with a supply bar that ends within two M5 pitches of it can only
# be reached on M4 from the left. A via on the M5 track just inside the macro
# passes the access check, but the router then pads the pin for minimum area
# towards the bar and leaves a short (wdata_in[59] of the reorder buffer). An
# M5 obstruction over that track, one spacing clear of the track on the left,
# takes the via away.
set m5 [$tech findLayer M5]
foreach entry $macros {
  lassign $entry name inst
  set master [$inst getMaster]
  set bars [pin_boxes $master M4 0]
  lassign [$inst getLocation] origin_x origin_y
  foreach pin [pin_boxes $master M4 1] {
    lassign $pin pin_x0 pin_y0 pin_x1 pin_y1
    foreach bar $bars {
      lassign $bar bar_x0 bar_y0 bar_x1 bar_y1
      if {$bar_y0 < $pin_y1 && $bar_y1 > $pin_y0 && $bar_x0 >= $pin_x1 &&
          $bar_x0 - $pin_x1 < 2 * $m5_pitch} {
        set x0 [expr {$origin_x + round($pin_x1 * $dbu)}]
        set x1 [expr {$x0 + round(0.75 * $m5_pitch * $dbu)}]
        set y0 [expr {$origin_y + round(($pin_y0 - $m5_pitch / 2.0) * $dbu)}]
        set y1 [expr {$origin_y + round(($pin_y1 + $m5_pitch / 2.0) * $dbu)}]
        odb::dbObstruction_create $block $m5 $x0 $y0 $x1 $y1
        break
      }
    }
  }
}
