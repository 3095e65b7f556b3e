`verilator_config

// The package serves every unit, so any one build leaves some constants unread
lint_off -rule UNUSEDPARAM -file "*/slk_pkg.sv"
lint_off -rule UNUSEDPARAM -file "*/slk_analyzer_pkg.sv"

// The stamp extractor takes a whole record and reads only the time stamp fields
lint_off -rule UNUSEDSIGNAL -file "*/slk_pkg.sv" -match "*'bits'*"

// A unit linted as a top leaves the inputs of its sink interfaces open. The
// elaboration check of synthesis still refuses any undriven interface signal.
lint_off -rule UNDRIVEN -file "*/slk_*_if.sv"

// Likewise a unit linted as a top leaves its own outputs in the analyzer's
// interfaces unread, and the signals that other units share unused
lint_off -rule UNUSEDSIGNAL -file "*/slk_analyzer_*_if.sv"

// The gain package serves every gain unit and its testbenches, so any one build leaves
// some constants unread
lint_off -rule UNUSEDPARAM -file "*/slk_gain_pkg.sv"

// A gain unit linted alone leaves the signals that other units share unused
lint_off -rule UNUSEDSIGNAL -file "*/slk_gain_*_if.sv"

// The filter package serves every filter unit and its testbenches, so any one build
// leaves some constants unread
lint_off -rule UNUSEDPARAM -file "*/slk_filter_pkg.sv"

// The field extractor takes a whole record and reads only the fields the rules use
lint_off -rule UNUSEDSIGNAL -file "*/slk_filter_pkg.sv" -match "*'record'*"

// A filter unit linted alone leaves the signals that other units share unused
lint_off -rule UNUSEDSIGNAL -file "*/slk_filter_*_if.sv"
