dv/filter/slk_tb_filter_netlist.sv
