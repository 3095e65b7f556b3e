rtl/checkers/slk_filter_input_checker.sv
rtl/checkers/slk_filter_judge_checker.sv
rtl/checkers/slk_filter_output_checker.sv
rtl/checkers/slk_filter_registers_checker.sv
rtl/checkers/slk_filter_top_checker.sv
