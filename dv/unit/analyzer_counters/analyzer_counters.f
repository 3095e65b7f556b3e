rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_control_if.sv
rtl/slk_analyzer_host_if.sv
rtl/slk_analyzer_counters.sv
rtl/slk_analyzer_registers.sv
dv/unit/analyzer_counters/slk_analyzer_counters_tb.sv
