rtl/slk_pkg.sv
build/top/icarus/slk_top_netlist.v
dv/tb/slk_tb_netlist.sv
