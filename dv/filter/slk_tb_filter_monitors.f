dv/tb/slk_tb_apb_monitor.sv
dv/filter/slk_tb_filter_port_monitor.sv
dv/filter/slk_tb_filter_cover.sv
dv/filter/slk_tb_filter_bind.sv
