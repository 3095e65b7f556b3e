# Analyzer history and engine proofs at a history of 4 entries
#
# history: unbounded, k-induction, readers popping at will
# gates: unbounded, k-induction, gate engine on five readers
# rossi: unbounded, k-induction, Rossi engine on its reader
# cover: reached within 32 clocks, both engines

[tasks]
history
gates
rossi
cover

[options]
history: mode prove
gates: mode prove
rossi: mode prove
~cover: depth 4
cover: mode cover
cover: depth 32

[engines]
~cover: smtbmc bitwuzla
cover: smtbmc yices

[script]
history: read_slang -D SLK_BEHAVIORAL_RAM -G USE_GATES=0 -G USE_ROSSI=0 -G CHECK_DATA=1 --top slk_analyzer_engines_formal slk_analyzer_pkg.sv slk_analyzer_control_if.sv slk_analyzer_event_if.sv slk_analyzer_read_if.sv slk_analyzer_increment_if.sv slk_ram_sp.sv slk_analyzer_history.sv slk_analyzer_gates.sv slk_analyzer_rossi.sv slk_analyzer_engines_formal.sv
gates: read_slang -D SLK_BEHAVIORAL_RAM -G USE_GATES=1 -G USE_ROSSI=0 -G CHECK_DATA=0 --top slk_analyzer_engines_formal slk_analyzer_pkg.sv slk_analyzer_control_if.sv slk_analyzer_event_if.sv slk_analyzer_read_if.sv slk_analyzer_increment_if.sv slk_ram_sp.sv slk_analyzer_history.sv slk_analyzer_gates.sv slk_analyzer_rossi.sv slk_analyzer_engines_formal.sv
rossi: read_slang -D SLK_BEHAVIORAL_RAM -G USE_GATES=0 -G USE_ROSSI=1 -G CHECK_DATA=0 --top slk_analyzer_engines_formal slk_analyzer_pkg.sv slk_analyzer_control_if.sv slk_analyzer_event_if.sv slk_analyzer_read_if.sv slk_analyzer_increment_if.sv slk_ram_sp.sv slk_analyzer_history.sv slk_analyzer_gates.sv slk_analyzer_rossi.sv slk_analyzer_engines_formal.sv
cover: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_COVER=1 --top slk_analyzer_engines_formal slk_analyzer_pkg.sv slk_analyzer_control_if.sv slk_analyzer_event_if.sv slk_analyzer_read_if.sv slk_analyzer_increment_if.sv slk_ram_sp.sv slk_analyzer_history.sv slk_analyzer_gates.sv slk_analyzer_rossi.sv slk_analyzer_engines_formal.sv
prep -top slk_analyzer_engines_formal

[files]
rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_control_if.sv
rtl/slk_analyzer_event_if.sv
rtl/slk_analyzer_read_if.sv
rtl/slk_analyzer_increment_if.sv
rtl/slk_ram_sp.sv
rtl/slk_analyzer_history.sv
rtl/slk_analyzer_gates.sv
rtl/slk_analyzer_rossi.sv
dv/formal/analyzer/slk_analyzer_engines_formal.sv
