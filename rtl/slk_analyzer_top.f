rtl/slk_pkg.sv
rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_event_if.sv
rtl/slk_analyzer_read_if.sv
rtl/slk_analyzer_increment_if.sv
rtl/slk_analyzer_host_if.sv
rtl/slk_analyzer_control_if.sv
rtl/slk_ram_sp.sv
rtl/slk_ram_1r1w.sv
rtl/slk_analyzer_input.sv
rtl/slk_analyzer_history.sv
rtl/slk_analyzer_gates.sv
rtl/slk_analyzer_rossi.sv
rtl/slk_analyzer_histogram.sv
rtl/slk_analyzer_counters.sv
rtl/slk_analyzer_registers.sv
rtl/slk_analyzer_top.sv
