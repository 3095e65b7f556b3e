rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_control_if.sv
rtl/slk_analyzer_event_if.sv
rtl/slk_analyzer_read_if.sv
rtl/slk_ram_sp.sv
rtl/slk_analyzer_history.sv
dv/unit/analyzer_history/slk_analyzer_history_tb.sv
