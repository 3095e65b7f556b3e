# Synthesis and timing reports for make synth

# Read the options
# Words come in pairs: -top T -out DIR -list F.f -lib L -lef L -sdc S
# -param N=V -define N -dont_use P -threads N -stages DIR. Repeat a word for more.
array set option {-threads 1 -stages {} -top {} -out {} -list {} -lib {} -lef {} -sdc {} -param {} -define {} -dont_use {}}
foreach {word value} $argv {
  if {![info exists option($word)]} {
    error "synth.tcl: unknown option $word"
  }
  if {$word eq "-threads" || $word eq "-stages"} {
    set option($word) $value
  } else {
    lappend option($word) $value
  }
}
foreach word {-top -out -list -lib -sdc} {
  if {[llength $option($word)] == 0} {
    error "synth.tcl: $word is missing"
  }
}
set top [lindex $option(-top) 0]
set out [lindex $option(-out) 0]
file mkdir $out

# Collect the sources of the file lists
set sources {}
foreach list $option(-list) {
  set channel [open $list r]
  foreach line [split [read $channel] "\n"] {
    set line [string trim $line]
    if {$line eq "" || [string match "//*" $line] || [string match "#*" $line]} {
      continue
    }
    if {[string match "-*" $line] || [string match "+*" $line]} {
      error "synth.tcl: $list: options in file lists are not read: $line"
    }
    lappend sources $line
  }
  close $channel
}

# Read the cell and macro libraries
# The first library sets the units, so the cells go ahead of the macros.
foreach library $option(-lib) {
  read_liberty $library
}
foreach lef $option(-lef) {
  if {[string match "*tech*" [file tail $lef]]} {
    read_lef -tech $lef
  } else {
    read_lef -library $lef
  }
}
if {[llength $option(-dont_use)] > 0} {
  set_dont_use -quiet $option(-dont_use)
}

# Read the design
set read_options [list -top $top -ignore_assertions]
foreach parameter $option(-param) {
  lappend read_options -parameter $parameter
}
foreach define $option(-define) {
  lappend read_options -define $define
}
read_rtl {*}$read_options {*}$sources
set_design_rules -same_polarity

# Synthesize against the constraints
set_thread_count $option(-threads)
foreach sdc $option(-sdc) {
  read_sdc $sdc
}
# Keep the inner stages for the equivalence checker where asked
if {$option(-stages) ne ""} {
  synthesize -stages $option(-stages)
} else {
  synthesize
}

# Write the netlist and the reports
write_netlist $out/netlist.v
report_results > $out/results.txt
report_cell_usage -flat > $out/cells.txt
report_memories > $out/memories.txt
report_estimate -path_count 4 > $out/estimate.txt
report_checks -path_count 200 -digits 1 > $out/paths.txt
report_checks -path_count 100000 -slack_max 100 -format end -digits 1 > $out/endpoints.txt
report_wns -digits 1 > $out/wns.txt
report_tns -digits 1 > $out/tns.txt
