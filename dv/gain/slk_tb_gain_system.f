dv/tb/slk_tb_sequencer.sv
dv/tb/slk_tb_apb_master.sv
dv/tb/slk_tb_axis_sink.sv
dv/tb/slk_tb_sync_driver.sv
dv/tb/slk_tb_companion_apb_master.sv
dv/analyzer/slk_tb_beat_logger.sv
dv/analyzer/slk_tb_irq_logger.sv
dv/gain/slk_tb_gain_code_logger.sv
dv/gain/slk_tb_gain_system_lanes.sv
dv/gain/slk_tb_gain_system.sv
