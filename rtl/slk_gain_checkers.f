rtl/checkers/slk_gain_input_checker.sv
rtl/checkers/slk_gain_tracker_checker.sv
rtl/checkers/slk_gain_loop_checker.sv
rtl/checkers/slk_gain_registers_checker.sv
rtl/checkers/slk_gain_top_checker.sv
rtl/checkers/slk_gain_engine_checker.sv
