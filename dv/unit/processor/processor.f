rtl/slk_pkg.sv
rtl/slk_event_if.sv
rtl/slk_record_if.sv
rtl/slk_table_if.sv
rtl/slk_sync.sv
rtl/slk_ram_sp.sv
rtl/slk_recip_rom.sv
rtl/slk_arbiter.sv
rtl/slk_ratio.sv
rtl/slk_threshold_table.sv
rtl/slk_event_processor.sv
rtl/slk_timebase.sv
dv/unit/processor/slk_event_processor_tb.sv
