# Gain loop unit test

TESTS += gain_loop
gain_loop_TOP := slk_gain_loop_tb
gain_loop_FILES := dv/unit/gain_loop/gain_loop.f
gain_loop_CHECKS := rtl/checkers/slk_gain_loop_checker.sv
gain_loop_SEEDS := 1 2
gain_loop_DUT := slk_gain_loop
# The loop's interface ports are beyond the Icarus parser
gain_loop_SIMS := team verilator
