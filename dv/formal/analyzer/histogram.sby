# Analyzer histogram proofs at 8 bins in 4 words of 4-bit bins
#
# forward: unbounded, k-induction
# cover: reached within 24 clocks, with 2-bit bins so that one saturates early

[tasks]
forward
cover

[options]
forward: mode prove
forward: depth 4
cover: mode cover
cover: depth 24

[engines]
forward: smtbmc bitwuzla
cover: smtbmc bitwuzla

[script]
forward: read_slang -D SLK_BEHAVIORAL_RAM --top slk_analyzer_histogram_formal slk_analyzer_pkg.sv slk_analyzer_increment_if.sv slk_analyzer_host_if.sv slk_ram_1r1w.sv slk_analyzer_histogram.sv slk_analyzer_histogram_formal.sv
cover: read_slang -D SLK_BEHAVIORAL_RAM -G VALUE_WIDTH=2 -G CHECK_COVER=1 --top slk_analyzer_histogram_formal slk_analyzer_pkg.sv slk_analyzer_increment_if.sv slk_analyzer_host_if.sv slk_ram_1r1w.sv slk_analyzer_histogram.sv slk_analyzer_histogram_formal.sv
prep -top slk_analyzer_histogram_formal

[files]
rtl/slk_analyzer_pkg.sv
rtl/slk_analyzer_increment_if.sv
rtl/slk_analyzer_host_if.sv
rtl/slk_ram_1r1w.sv
rtl/slk_analyzer_histogram.sv
dv/formal/analyzer/slk_analyzer_histogram_formal.sv
