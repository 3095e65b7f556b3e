# Filter judge unit test

TESTS += filter_judge
filter_judge_TOP := slk_tb_filter_judge
filter_judge_FILES := dv/unit/filter_judge/filter_judge.f
filter_judge_CHECKS := rtl/checkers/slk_filter_judge_checker.sv
filter_judge_SEEDS := 1 2
filter_judge_DUT := slk_filter_judge
# The judge's interface ports are beyond the Icarus parser
filter_judge_SIMS := team verilator
