rtl/checkers/slk_analyzer_history_checker.sv
