# Macros in columns from near the left edge of the core, pins facing right
#
# Every macro of the kit has all its pins on its left edge, one M4 pin on every
# third track, with the macro's own power rails ending 24 nm inside the pins.
# Placed by the stock placer, pin edges that faced another macro 2 to 5 um away
# left hundreds of routing violations. So each macro is mirrored (MY) to face a
# channel of cells, and its pin edge is put WME_MACRO_TRACK_GAP short of the
# next M5 track to its right.
#
# The register file is sensitive to that distance, because about half of its
# pins lie beside the ends of its wide M4 rails. With 4 nm the router left some
# 100 spacing faults a macro beside those pins, which only its last steps
# cleared. With 28 nm it reaches them on M4 and closes in its own iterations.
# In cur, 16, 36 and 40 nm left 200 to 860 faults that no step cleared.
set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [[ord::get_db_tech] getDbUnitsPerMicron]

proc to_dbu {microns} {
  return [expr {round($microns * $::dbu)}]
}

set halo [to_dbu [lindex $::env(MACRO_PLACE_HALO) 0]]
set channel [to_dbu $::env(WME_MACRO_CHANNEL)]
set margin [to_dbu $::env(WME_MACRO_MARGIN)]
set gap [expr {max([to_dbu $::env(WME_MACRO_GAP)], 2 * $halo)}]
set m5_pitch [to_dbu 0.048]
set m5_offset [to_dbu 0.012]
set track_gap [to_dbu $::env(WME_MACRO_TRACK_GAP)]
set row_pitch [to_dbu 2.16]

# Macros by master, tallest first, in name order
set macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {[$master isBlock]} {
    lappend macros [list [$master getHeight] [$inst getName] $inst]
  }
}
set macros [lsort -index 1 $macros]
set macros [lsort -integer -decreasing -index 0 $macros]

# The ports along the left edge route to the right past the first column, so
# that column keeps a margin of cells from the edge
set x_left [expr {[$core xMin] + $margin}]
set y_bottom [expr {[$core yMin] + $halo}]
set y_top [expr {[$core yMax] - $halo}]
set x [expr {$x_left}]
set y $y_bottom
set column_width 0

foreach entry $macros {
  set inst [lindex $entry 2]
  set master [$inst getMaster]
  set width [$master getWidth]
  set height [$master getHeight]

  # Next column once this one is full
  if {$y + $height > $y_top} {
    set x [expr {$x + $column_width + $channel}]
    set y $y_bottom
    set column_width 0
  }

  # Pin edge the set distance short of an M5 track
  set edge [expr {$x + $width}]
  set phase [expr {($edge - $m5_offset) % $m5_pitch}]
  set shift [expr {(2 * $m5_pitch - $track_gap - $phase) % $m5_pitch}]
  set place_x [expr {$x + $shift}]

  # Bottom on a common multiple of the M4 pitch and the row height
  set place_y [expr {(($y + $row_pitch - 1) / $row_pitch) * $row_pitch}]
  if {$place_x + $width > [$core xMax] - $halo || $place_y + $height > $y_top} {
    error "macro_columns.tcl: [$inst getName] does not fit in the core"
  }

  place_macro -macro_name [$inst getName] -orientation MY -exact \
    -location [list [expr {double($place_x) / $dbu}] [expr {double($place_y) / $dbu}]]
  $inst setPlacementStatus LOCKED

  set column_width [expr {max($column_width, $width + $shift)}]
  set y [expr {$place_y + $height + $gap}]
}
