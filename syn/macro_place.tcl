# SRAM macros of the array run. Every signal pin of these macros is on one edge (the bottom
# edge in R0), so each macro has a channel on that side for its pins and the cells that use
# them.
#
# The nine data macros stand in three rows of three from the lower left of the core, pins
# down, with a 200 um channel under each for the read register, the SECDED coders and the
# tie cells of its 350 pins, and 200 um between the columns.
#
# The 17 tag macros stand side by side along the top of the core, turned so that their pins
# face right, in the order of their bits, with a 90 um channel beside each. The code of a way
# lies in two neighbouring macros, so its decoder sits in one channel and reaches the other
# across the 75 um width of a macro on Metal5, and the channels open onto the pins on the top
# edge (syn/io_array.tcl).

set block [ord::get_db_block]
set core [$block getCoreArea]
set dbu [$block getDbUnitsPerMicron]
set site_w [expr {round(0.48 * $dbu)}]
set row_h [expr {round(3.78 * $dbu)}]
set edge_gap [expr {round(70 * $dbu)}]
set data_channel [expr {round(200 * $dbu)}]
set data_column_gap [expr {round(200 * $dbu)}]
set data_columns 3
set tag_channel [expr {round(90 * $dbu)}]

proc snap {value origin step} {
  return [expr {$origin + (($value - $origin + $step - 1) / $step) * $step}]
}

proc place_macro {inst orient x y} {
  $inst setOrient $orient
  $inst setLocation $x $y
  $inst setPlacementStatus LOCKED
}

set data_macros {}
set tag_macros {}
foreach inst [$block getInsts] {
  set master [$inst getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match *_1P_* [$master getName]]} {
    lappend data_macros [list [$inst getName] $inst]
  } else {
    lappend tag_macros [list [$inst getName] $inst]
  }
}

# Data macros
set index 0
foreach entry [lsort -dictionary -index 0 $data_macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set column [expr {$index % $data_columns}]
  set row [expr {$index / $data_columns}]
  set x [snap [expr {[$core xMin] + $edge_gap + $column * ([$master getWidth] + $data_column_gap)}] \
    [$core xMin] $site_w]
  set y [snap [expr {[$core yMin] + $data_channel + $row * ([$master getHeight] + $data_channel)}] \
    [$core yMin] $row_h]
  if {$x + [$master getWidth] > [$core xMax]} {
    error "macro_place.tcl: [$inst getName] does not fit in the core"
  }
  place_macro $inst R0 $x $y
  set data_top [expr {$y + [$master getHeight]}]
  incr index
}

# Tag macros, turned by 90 degrees, so that the bottom edge of the macro becomes its right side
set x [snap [expr {[$core xMin] + $edge_gap}] [$core xMin] $site_w]
foreach entry [lsort -dictionary -index 0 $tag_macros] {
  set inst [lindex $entry 1]
  set master [$inst getMaster]
  set width [$master getHeight]
  set height [$master getWidth]
  set y [snap [expr {[$core yMax] - $edge_gap - $height - $row_h}] [$core yMin] $row_h]
  if {$x + $width > [$core xMax] || $y < $data_top + $data_channel} {
    error "macro_place.tcl: [$inst getName] does not fit in the core"
  }
  place_macro $inst R90 $x $y
  set x [snap [expr {$x + $width + $tag_channel}] [$core xMin] $site_w]
}
