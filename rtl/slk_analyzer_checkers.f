rtl/checkers/slk_ram_1r1w_checker.sv
rtl/checkers/slk_analyzer_history_checker.sv
rtl/checkers/slk_analyzer_histogram_checker.sv
rtl/checkers/slk_analyzer_input_checker.sv
rtl/checkers/slk_analyzer_gates_checker.sv
rtl/checkers/slk_analyzer_rossi_checker.sv
rtl/checkers/slk_analyzer_registers_checker.sv
rtl/checkers/slk_analyzer_top_checker.sv
