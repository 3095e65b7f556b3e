dv/tb/slk_tb_sequencer.sv
dv/tb/slk_tb_companion_apb_master.sv
dv/analyzer/slk_tb_beat_logger.sv
dv/analyzer/slk_tb_irq_logger.sv
dv/filter/slk_tb_filter_source.sv
dv/filter/slk_tb_filter_sink.sv
dv/filter/slk_tb_filter_system.sv
