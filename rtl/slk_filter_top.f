rtl/slk_pkg.sv
rtl/slk_filter_pkg.sv
rtl/slk_filter_config_if.sv
rtl/slk_filter_record_if.sv
rtl/slk_filter_verdict_if.sv
rtl/slk_filter_credit_if.sv
rtl/slk_filter_count_if.sv
rtl/slk_filter_status_if.sv
rtl/slk_filter_input.sv
rtl/slk_filter_judge.sv
rtl/slk_filter_output.sv
rtl/slk_filter_counters.sv
rtl/slk_filter_registers.sv
rtl/slk_filter_top.sv
