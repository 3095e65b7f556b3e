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
rtl/slk_stuck_monitor.sv
rtl/slk_baseline.sv
rtl/slk_conditioner.sv
rtl/slk_cfd.sv
rtl/slk_interpolator.sv
rtl/slk_trigger.sv
rtl/slk_pileup.sv
rtl/slk_mark_history.sv
rtl/slk_gate_sums.sv
rtl/slk_integrator.sv
rtl/slk_channel.sv
rtl/slk_recip_rom.sv
rtl/slk_arbiter.sv
rtl/slk_ratio.sv
rtl/slk_threshold_table.sv
rtl/slk_event_processor.sv
rtl/slk_merger_min.sv
rtl/slk_merger.sv
rtl/slk_timebase.sv
rtl/slk_counters.sv
rtl/slk_channel_registers.sv
rtl/slk_registers.sv
rtl/slk_top.sv
