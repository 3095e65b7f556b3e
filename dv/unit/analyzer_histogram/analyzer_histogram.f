rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_increment_if.sv
rtl/slk_analyzer_host_if.sv
rtl/slk_ram_1r1w.sv
rtl/slk_analyzer_histogram.sv
dv/unit/analyzer_histogram/slk_analyzer_histogram_harness.sv
dv/unit/analyzer_histogram/slk_analyzer_histogram_tb.sv
