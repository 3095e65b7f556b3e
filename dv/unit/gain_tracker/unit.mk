# Gain tracker unit test

TESTS += gain_tracker
gain_tracker_TOP := slk_gain_tracker_tb
gain_tracker_FILES := dv/unit/gain_tracker/gain_tracker.f
gain_tracker_CHECKS := rtl/checkers/slk_gain_tracker_checker.sv
gain_tracker_SEEDS := 1 2
gain_tracker_DUT := slk_gain_tracker
# The tracker's interface ports are beyond the Icarus parser
gain_tracker_SIMS := team verilator
