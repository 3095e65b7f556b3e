rtl/checkers/slk_analyzer_gates_checker.sv
