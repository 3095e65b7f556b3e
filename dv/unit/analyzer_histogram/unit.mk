# Analyzer histogram unit test

TESTS += analyzer_histogram
analyzer_histogram_TOP := slk_analyzer_histogram_tb
analyzer_histogram_FILES := dv/unit/analyzer_histogram/analyzer_histogram.f
analyzer_histogram_CHECKS := rtl/checkers/slk_ram_1r1w_checker.sv rtl/checkers/slk_analyzer_histogram_checker.sv
analyzer_histogram_SEEDS := 1 2 3 4
analyzer_histogram_DUT := slk_analyzer_histogram fakeregfile_128x64
# The unit's interface ports are beyond the Icarus parser
analyzer_histogram_SIMS := team verilator
