rtl/slk_gain_pkg.sv
rtl/slk_gain_config_if.sv
rtl/slk_gain_update_if.sv
rtl/slk_gain_count_if.sv
rtl/slk_gain_status_if.sv
rtl/slk_gain_loop.sv
dv/unit/gain_loop/slk_gain_loop_tb.sv
