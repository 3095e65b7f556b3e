rtl/slk_pkg.sv
rtl/slk_filter_pkg.sv
rtl/slk_filter_config_if.sv
rtl/slk_filter_record_if.sv
rtl/slk_filter_verdict_if.sv
rtl/slk_filter_count_if.sv
rtl/slk_filter_status_if.sv
rtl/slk_filter_judge.sv
dv/unit/filter_judge/slk_tb_filter_judge.sv
