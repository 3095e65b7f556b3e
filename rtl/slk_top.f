rtl/slk_pkg.sv
rtl/slk_activity_if.sv
rtl/slk_channel_ctrl_if.sv
rtl/slk_event_if.sv
rtl/slk_mark_if.sv
rtl/slk_record_if.sv
rtl/slk_sample_if.sv
rtl/slk_table_if.sv
rtl/slk_trigger_if.sv
rtl/slk_sync.sv
rtl/slk_ram_sp.sv
rtl/slk_ram_1r1w.sv
rtl/slk_merger_min.sv
rtl/slk_merger.sv
