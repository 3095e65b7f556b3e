rtl/slk_sync.sv
rtl/slk_ram_sp.sv
rtl/slk_ram_1r1w.sv
