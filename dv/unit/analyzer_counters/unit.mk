# Analyzer counter bank through the register block

TESTS += analyzer_counters
analyzer_counters_TOP := slk_analyzer_counters_tb
analyzer_counters_FILES := dv/unit/analyzer_counters/analyzer_counters.f
analyzer_counters_CHECKS := rtl/checkers/slk_analyzer_registers_checker.sv
analyzer_counters_SEEDS := 1 2
analyzer_counters_DUT := slk_analyzer_registers
# A million clocks of a small block, so Verilator alone runs it
analyzer_counters_SIMS := verilator
