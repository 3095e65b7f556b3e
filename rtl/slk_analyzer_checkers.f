rtl/checkers/slk_ram_1r1w_checker.sv
rtl/checkers/slk_analyzer_histogram_checker.sv
