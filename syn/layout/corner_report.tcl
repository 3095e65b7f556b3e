# Corner and routing figures after the final extraction

set figures_file [file join $::env(REPORTS_DIR) 6_signoff.txt]
set figures [open $figures_file w]

# Run a report into a scratch file and give back its text
proc report_text {args} {
  set scratch [file join $::env(REPORTS_DIR) 6_signoff_report.tmp]
  {*}$args > $scratch
  set channel [open $scratch r]
  set text [read $channel]
  close $channel
  file delete $scratch
  return $text
}

# Read the slack column of an endpoint report
proc endpoint_slacks {text} {
  set slacks {}
  foreach line [split $text "\n"] {
    if {[regexp {\s(-?[\d.]+)\s+\((MET|VIOLATED)\)\s*$} $line -> slack]} {
      lappend slacks $slack
    }
  }
  return $slacks
}

# Time each corner for setup and hold
foreach corner $::env(CORNERS) {
  foreach {check delay} {setup max hold min} {
    set slacks [endpoint_slacks [report_text report_checks -corner $corner -path_delay $delay -format end \
      -group_path_count 1000000 -endpoint_path_count 1]]
    set worst none
    set total 0.0
    foreach slack $slacks {
      if {$worst eq "none" || $slack < $worst} {
        set worst $slack
      }
      if {$slack < 0} {
        set total [expr {$total + $slack}]
      }
    }
    puts $figures [format "timing %s %s ends %d worst %s tns %.2f" $corner $check [llength $slacks] \
      $worst $total]
    report_checks -corner $corner -path_delay $delay -group_path_count 1 -fields {fanout} \
      > [file join $::env(REPORTS_DIR) 6_signoff_${corner}_${check}.rpt]
  }
}

# Count the drivers without extracted parasitics, which would leave the figures above on
# estimated wires or none. An output pin whose net reaches nothing else, such as an unused
# carry of an adder cell, has no wire to extract and is counted apart.
set annotation [split [report_text report_parasitic_annotation -report_unannotated] "\n"]
set heading none
set counted {whole 0 part 0}
set found {whole 0 part 0 dangling 0}
foreach line $annotation {
  if {[regexp {^Found (\d+) unannotated drivers} $line -> count]} {
    set heading whole
    dict set counted whole $count
  } elseif {[regexp {^Found (\d+) partially unannotated drivers} $line -> count]} {
    set heading part
    dict set counted part $count
  } elseif {[regexp {^\s+(\S+)$} $line -> pin] && $heading ne "none"} {
    set net [get_nets -quiet -of_objects [get_pins -quiet $pin]]
    set reach 0
    if {$net ne ""} {
      set reach [expr {[llength [get_pins -quiet -of_objects $net]] + [llength [get_ports -quiet -of_objects $net]]}]
    }
    if {$heading eq "whole" && $net ne "" && $reach == 1} {
      dict incr found dangling
    } else {
      dict incr found $heading
    }
  } elseif {[string trim $line] ne ""} {
    error "corner_report.tcl: unparsed line of the parasitic annotation report: $line"
  }
}
if {[dict get $counted whole] != [dict get $found whole] + [dict get $found dangling]
    || [dict get $counted part] != [dict get $found part]} {
  error "corner_report.tcl: the parasitic annotation report lists other counts than it gives"
}
puts $figures [format "parasitics unannotated %d partial %d dangling %d" [dict get $found whole] \
  [dict get $found part] [dict get $found dangling]]

# Give the period of every clock, which the summary compares with the stated clock
foreach clock [all_clocks] {
  puts $figures [format "clock %s period %.1f" [get_name $clock] [get_property $clock period]]
}

# Read back the constraints in force. Each port must have a minimum and a maximum delay of
# different values; every other command than the clock and the port delays is listed, and
# the summary fails on any that the Makefile does not name as a reasoned exception.
set scratch [file join $::env(REPORTS_DIR) 6_signoff_sdc.tmp]
write_sdc $scratch
set channel [open $scratch r]
set text [string map [list "\\\n" " "] [read $channel]]
close $channel
file delete $scratch
array set port_delay {}
set commands {}
foreach line [split $text "\n"] {
  set line [regsub -all {\s+} [string trim $line] " "]
  if {$line eq "" || [string index $line 0] eq "#"} {
    continue
  }
  if {[regexp {^set_(input|output)_delay (\S+) (.*)\[get_ports (\{[^\}]+\}|[^\s\{\}]+)\]$} $line -> \
      direction value options port]} {
    set port [string trim $port "{}"]
    set kinds {}
    foreach kind {min max} {
      if {[string match "*-$kind *" $options]} {
        lappend kinds $kind
      }
    }
    if {$kinds eq {}} {
      set kinds {min max}
    }
    foreach kind $kinds {
      lappend port_delay($port,$kind) $value
    }
    set port_delay($port,seen) 1
    continue
  }
  if {[regexp {^(current_design|create_clock|set_propagated_clock) } $line]} {
    continue
  }
  lappend commands $line
}
set delay_faults {}
foreach key [array names port_delay *,seen] {
  set port [lindex [split $key ,] 0]
  foreach kind {min max} {
    if {![info exists port_delay($port,$kind)]} {
      lappend delay_faults "$port has no $kind delay"
    }
  }
  if {[info exists port_delay($port,min)] && [info exists port_delay($port,max)]} {
    foreach value $port_delay($port,max) {
      if {$value in $port_delay($port,min)} {
        lappend delay_faults "$port has one value for its minimum and maximum delay"
        break
      }
    }
  }
}
puts $figures "port_delays [llength [array names port_delay *,seen]] faults [llength $delay_faults]"
foreach fault [lsort $delay_faults] {
  puts $figures "port_delay_fault $fault"
}
foreach command $commands {
  puts $figures "constraint $command"
}

# Name the libraries of each corner
foreach corner $::env(CORNERS) {
  set names {}
  foreach file $::env(${corner}_LIB_FILES) {
    lappend names [file tail $file]
  }
  puts $figures "libraries $corner [join $names { }]"
}

# List the constraint faults: a port without its minimum or maximum delay, an unclocked
# register, an endpoint no path constrains, a loop or a clock defined twice. Any of them leaves
# a path out of the slack figures above, so the summary fails on each. The check prints one
# line per fault with the names indented below it; any other line counts as a fault too.
set text [report_text check_setup -verbose]
set channel [open [file join $::env(REPORTS_DIR) 6_signoff_constraints.rpt] w]
puts -nonewline $channel $text
close $channel
set warnings {}
foreach line [split $text "\n"] {
  if {[string trim $line] ne "" && ![string match "  *" $line]} {
    lappend warnings $line
  }
}
puts $figures "constraint_faults [llength $warnings]"
foreach line $warnings {
  puts $figures "constraint_fault $line"
}

# Count the signal nets without wires
set block [ord::get_db_block]
set nets 0
set open_nets {}
foreach net [$block getNets] {
  if {[$net isSpecial] || [$net getSigType] in {POWER GROUND}} {
    continue
  }
  set pins [expr {[llength [$net getITerms]] + [llength [$net getBTerms]]}]
  if {$pins < 2} {
    continue
  }
  incr nets
  if {[$net getWire] eq "NULL"} {
    lappend open_nets [$net getName]
  }
}
puts $figures "nets $nets unrouted [llength $open_nets]"
foreach name [lrange $open_nets 0 19] {
  puts $figures "unrouted_net $name"
}

# Record area and use of the core
set core_area [expr {[[$block getCoreArea] area] / double([$block getDbUnitsPerMicron]) ** 2}]
set cell_area 0.0
set cells 0
set macros 0
foreach instance [$block getInsts] {
  set master [$instance getMaster]
  if {[$master isFiller] || [$master getType] in {CORE_SPACER ENDCAP ENDCAP_PRE ENDCAP_POST CORE_WELLTAP}} {
    continue
  }
  incr cells
  if {[$master isBlock]} {
    incr macros
  }
  set cell_area [expr {$cell_area + [$master getWidth] * double([$master getHeight]) \
    / double([$block getDbUnitsPerMicron]) ** 2}]
}
puts $figures [format "cells %d macros %d area %.1f core %.1f utilization %.3f" $cells $macros \
  $cell_area $core_area [expr {$cell_area / $core_area}]]
close $figures
puts "signoff figures in $figures_file"
