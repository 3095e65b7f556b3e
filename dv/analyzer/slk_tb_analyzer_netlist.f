build/analyzer/icarus/slk_analyzer_top_netlist.v
dv/analyzer/slk_tb_analyzer_netlist.sv
