rtl/checkers/slk_analyzer_gates_checker.sv
rtl/checkers/slk_analyzer_rossi_checker.sv
