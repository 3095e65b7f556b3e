rtl/checkers/slk_ram_1r1w_checker.sv
rtl/checkers/slk_merger_checker.sv
