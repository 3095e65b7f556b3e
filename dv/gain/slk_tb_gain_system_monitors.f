dv/tb/slk_tb_apb_monitor.sv
dv/tb/slk_tb_axis_monitor.sv
dv/analyzer/slk_tb_analyzer_axis_monitor.sv
dv/gain/slk_tb_gain_port_monitor.sv
dv/gain/slk_tb_gain_system_bind.sv
