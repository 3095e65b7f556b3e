dv/tb/slk_tb_apb_monitor.sv
dv/tb/slk_tb_axis_monitor.sv
dv/tb/slk_tb_bind.sv
