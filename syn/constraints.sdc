# Salakot-PSD block constraints

# Times are in picoseconds, the unit of the ASAP7 cell libraries.

# Define the clock
set clock_period 2000
create_clock -name clk -period $clock_period [get_ports clk]

# Budget the block's ports
# The neighbouring logic launches and captures these ports with its own
# registers on clk, so the block gives it 30 % of the period at the far side.
# The minimum is a small positive value for the hold check of a register
# placed next to the port.
set io_max [expr {0.30 * $clock_period}]
set io_min 50
set data_inputs [all_inputs -no_clocks]
set_input_delay -clock clk -max $io_max $data_inputs
set_input_delay -clock clk -min $io_min $data_inputs
set_output_delay -clock clk -max $io_max [all_outputs]
set_output_delay -clock clk -min $io_min [all_outputs]

# Leave the sync input untimed
# sync_in is asynchronous to clk and feeds only the first flop of a
# two-flop synchronizer, so no timing relation exists to check.
set sync_ports [get_ports -quiet sync_in]
if {[llength $sync_ports] > 0} {
  set_false_path -from $sync_ports
}
