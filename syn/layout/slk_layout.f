syn/layout/slk_channel_layout.sv
syn/layout/slk_event_processor_layout.sv
syn/layout/slk_merger_layout.sv
syn/layout/slk_registers_layout.sv
