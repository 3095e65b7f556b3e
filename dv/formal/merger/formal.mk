# Event merger proofs, one entry per task

FORMAL += merger_order merger_channel merger_cover
merger_order_SBY := dv/formal/merger/merger.sby order
merger_channel_SBY := dv/formal/merger/merger.sby channel
merger_cover_SBY := dv/formal/merger/merger.sby cover
