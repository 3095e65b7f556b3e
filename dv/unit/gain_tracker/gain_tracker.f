rtl/slk_gain_pkg.sv
rtl/slk_gain_config_if.sv
rtl/slk_gain_hit_if.sv
rtl/slk_gain_update_if.sv
rtl/slk_gain_count_if.sv
rtl/slk_gain_status_if.sv
rtl/slk_gain_tracker_channel.sv
rtl/slk_gain_tracker.sv
dv/unit/gain_tracker/slk_gain_tracker_tb.sv
