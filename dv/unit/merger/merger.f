rtl/slk_pkg.sv
rtl/slk_record_if.sv
rtl/slk_ram_1r1w.sv
rtl/slk_merger_min.sv
rtl/slk_merger.sv
dv/unit/merger/slk_merger_tb.sv
