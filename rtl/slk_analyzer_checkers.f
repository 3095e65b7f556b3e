rtl/checkers/slk_analyzer_input_checker.sv
