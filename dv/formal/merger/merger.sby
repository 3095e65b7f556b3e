# Event merger proofs
#
# order: unbounded, k-induction of depth 1 over every assertion but the
#   per-channel tags, on four channels, queues of four records, a 6-bit time
#   base and a release age of 8
# channel: bounded, 16 clocks from reset, 8-bit time base counting by one,
#   release age 20
# cover: reached within 16 clocks, same shape as channel

[tasks]
order
channel
cover

[options]
order: mode prove
order: depth 1
order: timeout 900
channel: mode bmc
channel: depth 16
cover: mode cover
cover: depth 16

[engines]
order: smtbmc bitwuzla
channel: abc bmc3
cover: smtbmc yices

[script]
order: read_slang -D SLK_BEHAVIORAL_RAM -G TIME_WIDTH=6 -G L_RELEASE=8 -G CHECK_CHANNEL=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
channel: read_slang -D SLK_BEHAVIORAL_RAM -G FREE_STEP=0 -G CHECK_HANDSHAKE=0 -G CHECK_ORDER=0 -G CHECK_COUNT=0 -G CHECK_STATE=0 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
cover: read_slang -D SLK_BEHAVIORAL_RAM -G FREE_STEP=0 -G CHECK_HANDSHAKE=0 -G CHECK_ORDER=0 -G CHECK_CHANNEL=0 -G CHECK_COUNT=0 -G CHECK_STATE=0 -G CHECK_COVER=1 --top slk_merger_formal slk_pkg.sv slk_record_if.sv slk_ram_1r1w.sv slk_merger_min.sv slk_merger.sv slk_merger_formal.sv
prep -top slk_merger_formal
# Cut the unused bits of the 256-bit records out of the induction
order: memory_map
order: opt -fast
order: splitcells
order: splitnets
order: opt_clean

[files]
rtl/slk_pkg.sv
rtl/slk_record_if.sv
rtl/slk_ram_1r1w.sv
rtl/slk_merger_min.sv
rtl/slk_merger.sv
dv/formal/merger/slk_merger_formal.sv
