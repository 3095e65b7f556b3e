# Merger macro placement

# Place the four record RAMs in two columns at the core's left and right
# edges, pins toward the core and never flipped top to bottom. Flipped or
# facing another macro, the dense M4 pins of the register-file macro were hemmed
# in by its own supply straps and the router left hundreds of violations.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]

# Collect the macros in name order
set macros {}
foreach instance [$block getInsts] {
  if {[[$instance getMaster] isBlock]} {
    lappend macros $instance
  }
}
set macros [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} $macros]

# Keep the M4 pins on their tracks: the bottom edge sits on a multiple of
# both the row height and the M4 pitch
set grid 2.16
set height [expr {[[[lindex $macros 0] getMaster] getHeight] / double($dbu)}]
set step [expr {$grid * ceil($height / $grid + 1)}]
set base [expr {$grid * ceil(($core_bottom + 2.0) / $grid)}]

set index 0
foreach instance $macros {
  set width [expr {[[$instance getMaster] getWidth] / double($dbu)}]
  set row [expr {$index / 2}]
  set y [expr {$base + $row * $step}]
  if {$index % 2 == 0} {
    set x [expr {0.054 * ceil(($core_left + 1.0) / 0.054)}]
    set orientation MY
  } else {
    set x [expr {0.054 * floor(($core_right - 1.0 - $width) / 0.054)}]
    set orientation R0
  }
  place_macro -macro_name [$instance getName] -location [list $x $y] -orientation $orientation
  incr index
}
