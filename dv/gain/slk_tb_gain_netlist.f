build/gain/icarus/slk_gain_top_netlist.v
dv/gain/slk_tb_gain_netlist.sv
