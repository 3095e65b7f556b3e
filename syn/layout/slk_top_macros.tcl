# Discriminator macro placement

# Every macro stands at a core edge, upright and never flipped top to bottom.
# The event processor's four table RAMs and the merger's four register files
# form one column at the left edge, pins toward the core. The 32 delay-line
# RAMs go round the other three edges in channel order, two to a channel:
# along the bottom row from the left, up the right column, then along the top
# row from the right. In the rows the pins face sideways into a channel of
# cells, toward the middle of the core. The macro placer's own choice left the
# register files off the M4 track grid and the router left hundreds of
# violations at their pins.
set block [ord::get_db_block]
set dbu [$block getDbUnitsPerMicron]
set core [$block getCoreArea]
set core_left [expr {[$core xMin] / double($dbu)}]
set core_right [expr {[$core xMax] / double($dbu)}]
set core_bottom [expr {[$core yMin] / double($dbu)}]
set core_top [expr {[$core yMax] / double($dbu)}]

# Sort the macros by their owner
set table {}
set store {}
array set delay_line {}
foreach instance [$block getInsts] {
  if {![[$instance getMaster] isBlock]} {
    continue
  }
  set name [$instance getName]
  if {[regexp {^gen_channel\\?\[(\d+)\\?\]\.u_channel\.gen_delay_line\\?\[(\d+)\\?\]} $name -> channel line]} {
    set delay_line([expr {2 * $channel + $line}]) $instance
  } elseif {[string match "u_event_processor.*" $name]} {
    lappend table $instance
  } elseif {[string match "u_merger.*" $name]} {
    lappend store $instance
  } else {
    error "slk_top_macros.tcl: no place for macro $name"
  }
}
if {[array size delay_line] != 32 || [llength $table] != 4 || [llength $store] != 4} {
  error "slk_top_macros.tcl: expected 32 delay-line RAMs, 4 table RAMs and 4 register files,\
    found [array size delay_line], [llength $table] and [llength $store]"
}
set by_name {apply {{a b} {string compare [$a getName] [$b getName]}}}
set table [lsort -command $by_name $table]
set store [lsort -command $by_name $store]
set channels {}
for {set index 0} {$index < 32} {incr index} {
  lappend channels $delay_line($index)
}

# Keep the M4 pins on their tracks: every bottom edge sits on a multiple of
# both the row height and the M4 pitch, every left edge on the site width
set grid 2.16
set site 0.054
proc width_of {instance dbu} {
  return [expr {[[$instance getMaster] getWidth] / double($dbu)}]
}
proc height_of {instance dbu} {
  return [expr {[[$instance getMaster] getHeight] / double($dbu)}]
}
proc step_of {instance dbu grid} {
  return [expr {$grid * ceil([height_of $instance $dbu] / $grid + 1)}]
}

set ram [lindex $channels 0]
set ram_width [width_of $ram $dbu]
set ram_height [height_of $ram $dbu]
set ram_step [step_of $ram $dbu $grid]
set bottom [expr {$grid * ceil(($core_bottom + 2.0) / $grid)}]
set top [expr {$grid * floor(($core_top - 2.0 - $ram_height) / $grid)}]
set left [expr {$site * ceil(($core_left + 1.0) / $site)}]
set right [expr {$site * floor(($core_right - 1.0 - $ram_width) / $site)}]

# Stack the table RAMs and register files, centred on the core's height
set column [concat $table $store]
set length [height_of [lindex $column end] $dbu]
foreach instance [lrange $column 0 end-1] {
  set length [expr {$length + [step_of $instance $dbu $grid]}]
}
set y [expr {$grid * round(($core_bottom + $core_top - $length) / 2.0 / $grid)}]
foreach instance $column {
  place_macro -macro_name [$instance getName] -location [list $left $y] -orientation MY
  set y [expr {$y + [step_of $instance $dbu $grid]}]
}

# Share a row's width between its RAMs and its gaps. The middle gap, where
# two pin edges face each other, is twice as wide as the others.
proc row_places {count from to width site} {
  set gap [expr {($to - $from - $count * $width) / ($count + 2)}]
  set places {}
  set x [expr {$from + $gap}]
  for {set index 0} {$index < $count} {incr index} {
    if {$index == $count / 2} {
      set x [expr {$x + $gap}]
    }
    lappend places [expr {$site * round($x / $site)}]
    set x [expr {$x + $width + $gap}]
  }
  return $places
}
set row_from [expr {$left + $ram_width}]
set row_to $right
set row_count 12
set places [row_places $row_count $row_from $row_to $ram_width $site]

# Place channels 0 to 5 along the bottom row
for {set index 0} {$index < $row_count} {incr index} {
  set orientation [expr {$index < $row_count / 2 ? "MY" : "R0"}]
  place_macro -macro_name [[lindex $channels $index] getName] \
    -location [list [lindex $places $index] $bottom] -orientation $orientation
}

# Place channels 6 to 9 up the right column
for {set index 0} {$index < 8} {incr index} {
  set y [expr {$bottom + $index * $ram_step}]
  place_macro -macro_name [[lindex $channels [expr {$row_count + $index}]] getName] \
    -location [list $right $y] -orientation R0
}

# Place channels 10 to 15 along the top row, from the right
for {set index 0} {$index < $row_count} {incr index} {
  set slot [expr {$row_count - 1 - $index}]
  set orientation [expr {$slot < $row_count / 2 ? "MY" : "R0"}]
  place_macro -macro_name [[lindex $channels [expr {$row_count + 8 + $index}]] getName] \
    -location [list [lindex $places $slot] $top] -orientation $orientation
}
