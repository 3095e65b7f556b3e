dv/tb/slk_tb_sequencer.sv
dv/tb/slk_tb_companion_apb_master.sv
dv/analyzer/slk_tb_axis_source.sv
dv/analyzer/slk_tb_beat_logger.sv
dv/analyzer/slk_tb_irq_logger.sv
dv/tb/slk_tb_companion_bench.sv
dv/analyzer/slk_tb_analyzer_top.sv
