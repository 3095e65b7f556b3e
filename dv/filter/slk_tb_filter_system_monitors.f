dv/tb/slk_tb_apb_monitor.sv
dv/filter/slk_tb_filter_port_monitor.sv
dv/analyzer/slk_tb_analyzer_axis_monitor.sv
dv/filter/slk_tb_filter_system_bind.sv
