# Reset exception for timing before placement

# Leave the reset port out of the reports until placement
# rst_n reaches every register as one unbuffered net until placement builds
# its tree, so its delay before then says nothing about the layout. The
# routed timing checks it with the block constraints alone.
set reset_ports [get_ports -quiet rst_n]
if {[llength $reset_ports] > 0} {
  set_false_path -from $reset_ports
}
