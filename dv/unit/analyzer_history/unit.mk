# Analyzer event history unit test

TESTS += analyzer_history
analyzer_history_TOP := slk_analyzer_history_tb
analyzer_history_FILES := dv/unit/analyzer_history/analyzer_history.f
analyzer_history_CHECKS := rtl/checkers/slk_analyzer_history_checker.sv
analyzer_history_SEEDS := 1 2 3 4
analyzer_history_DUT := slk_analyzer_history
# The history's interface ports are beyond the Icarus parser
analyzer_history_SIMS := team verilator
