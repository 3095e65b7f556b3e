[tasks]
handshake
order
channel
count
cover

[options]
~cover: mode bmc
cover: mode cover
~order: depth 16
order: depth 15

[engines]
~cover: abc bmc3
cover: smtbmc yices

[script]
handshake: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_ORDER=0 -G CHECK_CHANNEL=0 -G CHECK_COUNT=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
order: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_HANDSHAKE=0 -G CHECK_CHANNEL=0 -G CHECK_COUNT=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
channel: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_HANDSHAKE=0 -G CHECK_ORDER=0 -G CHECK_COUNT=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
count: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_HANDSHAKE=0 -G CHECK_ORDER=0 -G CHECK_CHANNEL=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
cover: read_slang -D SLK_BEHAVIORAL_RAM -G CHECK_HANDSHAKE=0 -G CHECK_ORDER=0 -G CHECK_CHANNEL=0 -G CHECK_COUNT=0 -G CHECK_COVER=1 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
prep -top slk_merger_formal

[files]
rtl/slk_pkg.sv
rtl/slk_record_if.sv
rtl/slk_ram_1r1w.sv
rtl/slk_merger_min.sv
rtl/slk_merger.sv
dv/formal/merger/slk_merger_formal.sv
