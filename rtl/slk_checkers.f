rtl/checkers/slk_baseline_checker.sv
rtl/checkers/slk_channel_checker.sv
rtl/checkers/slk_conditioner_checker.sv
rtl/checkers/slk_counters_checker.sv
rtl/checkers/slk_event_processor_checker.sv
rtl/checkers/slk_integrator_checker.sv
rtl/checkers/slk_merger_checker.sv
rtl/checkers/slk_pileup_checker.sv
rtl/checkers/slk_ram_1r1w_checker.sv
rtl/checkers/slk_registers_checker.sv
rtl/checkers/slk_threshold_table_checker.sv
rtl/checkers/slk_timebase_checker.sv
rtl/checkers/slk_trigger_checker.sv
