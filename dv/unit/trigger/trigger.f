rtl/slk_pkg.sv
rtl/slk_sample_if.sv
rtl/slk_activity_if.sv
rtl/slk_trigger_if.sv
rtl/slk_cfd.sv
rtl/slk_interpolator.sv
rtl/slk_trigger.sv
dv/unit/trigger/tb_slk_trigger.sv
