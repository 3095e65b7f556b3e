dv/tb/slk_tb_apb_monitor.sv
dv/analyzer/slk_tb_analyzer_axis_monitor.sv
dv/analyzer/slk_tb_analyzer_bind.sv
dv/analyzer/slk_tb_analyzer_cover.sv
