rtl/checkers/slk_ram_1r1w_checker.sv
