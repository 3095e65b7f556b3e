# Event merger unit test

TESTS += merger
merger_TOP := slk_merger_tb
merger_FILES := dv/unit/merger/merger.f
merger_CHECKS := rtl/checkers/slk_ram_1r1w_checker.sv rtl/checkers/slk_merger_checker.sv
merger_SEEDS := 1 2 3 4
merger_DUT := slk_merger
# The merger's interface port is beyond the Icarus parser
merger_SIMS := team verilator
