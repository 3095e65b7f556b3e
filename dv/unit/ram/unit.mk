# RAM and synchronizer wrappers

TESTS += ram
ram_TOP := slk_ram_tb
ram_FILES := dv/unit/ram/ram.f dv/unit/ram/slk_ram_tb.sv
ram_SEEDS := 1 2 3
ram_SIMS := team verilator icarus
ram_DUT := slk_ram_sp slk_ram_1r1w
ram_CHECKS := rtl/checkers/slk_ram_1r1w_checker.sv
