# Gain engine proofs on four channels with batches of 16 records

[tasks]
updates
loop
loop_value
codes
records
cover

[options]
~cover: mode prove
~cover: depth 16
cover: mode cover
cover: depth 60

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
updates: read_slang -G CHECK_LOOP=0 -G CHECK_CODES=0 -G CHECK_RECORDS=0 -G CHECK_LOOP_VALUE=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
loop: read_slang -G CHECK_UPDATES=0 -G CHECK_CODES=0 -G CHECK_RECORDS=0 -G CHECK_LOOP_VALUE=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
loop_value: read_slang -G CHECK_UPDATES=0 -G CHECK_LOOP=0 -G CHECK_CODES=0 -G CHECK_RECORDS=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
codes: read_slang -G CHECK_UPDATES=0 -G CHECK_LOOP=0 -G CHECK_RECORDS=0 -G CHECK_LOOP_VALUE=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
records: read_slang -G CHECK_UPDATES=0 -G CHECK_LOOP=0 -G CHECK_CODES=0 -G CHECK_LOOP_VALUE=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
cover: read_slang -G CHECK_UPDATES=0 -G CHECK_LOOP=0 -G CHECK_CODES=0 -G CHECK_RECORDS=0 -G CHECK_COVER=1 -G CHECK_LOOP_VALUE=0 --top slk_gain_formal slk_pkg.sv slk_gain_pkg.sv slk_gain_config_if.sv slk_gain_hit_if.sv slk_gain_update_if.sv slk_gain_count_if.sv slk_gain_status_if.sv slk_gain_input.sv slk_gain_tracker_channel.sv slk_gain_tracker.sv slk_gain_loop.sv slk_gain_formal.sv
prep -top slk_gain_formal

[files]
rtl/slk_pkg.sv
rtl/slk_gain_pkg.sv
rtl/slk_gain_config_if.sv
rtl/slk_gain_hit_if.sv
rtl/slk_gain_update_if.sv
rtl/slk_gain_count_if.sv
rtl/slk_gain_status_if.sv
rtl/slk_gain_input.sv
rtl/slk_gain_tracker_channel.sv
rtl/slk_gain_tracker.sv
rtl/slk_gain_loop.sv
dv/formal/gain/slk_gain_formal.sv
