# Analyzer macro placement

# Place the history RAM at the core's right edge and the four histogram
# register files in one column at its left edge, every macro with its pins
# toward the core and never flipped top to bottom. The macro placer's own
# choice flipped the register files and set them inside the core, and the
# router left hundreds of violations around their M4 pins.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# Sort the macros into the history RAM and the register files
set history {}
set register_files {}
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {![$master isBlock]} {
    continue
  }
  if {[string match "fakeram7_2048x39*" [$master getName]]} {
    lappend history $instance
  } else {
    lappend register_files $instance
  }
}
if {[llength $history] != 1 || [llength $register_files] != 4} {
  error "slk_analyzer_top_macros.tcl: expected one history RAM and four register files"
}
set register_files [lsort -command {apply {{a b} {string compare [$a getName] [$b getName]}}} \
  $register_files]

# Keep the M4 pins on their tracks: every bottom edge sits on a multiple of
# both the row height and the M4 pitch
set grid 2.16
proc height_of {instance dbu} {
  return [expr {[[$instance getMaster] getHeight] / double($dbu)}]
}
proc width_of {instance dbu} {
  return [expr {[[$instance getMaster] getWidth] / double($dbu)}]
}

# Place the history RAM
set instance [lindex $history 0]
set x [expr {0.054 * floor(($core_right - 1.0 - [width_of $instance $dbu]) / 0.054)}]
set y [expr {$grid * ceil(($core_bottom + 2.0) / $grid)}]
place_macro -macro_name [$instance getName] -location [list $x $y] -orientation R0

# Stack the register files, centred on the core's height
set height [height_of [lindex $register_files 0] $dbu]
set step [expr {$grid * ceil($height / $grid + 1)}]
set column [expr {3 * $step + $height}]
set base [expr {$grid * round(($core_bottom + $core_top - $column) / 2.0 / $grid)}]
set x [expr {0.054 * ceil(($core_left + 1.0) / 0.054)}]
set index 0
foreach instance $register_files {
  set y [expr {$base + $index * $step}]
  place_macro -macro_name [$instance getName] -location [list $x $y] -orientation MY
  incr index
}
