# Gain engine proofs, one entry per task

FORMAL += gain_updates gain_loop gain_loop_value gain_codes gain_records gain_cover
gain_updates_SBY := dv/formal/gain/gain.sby updates
gain_loop_SBY := dv/formal/gain/gain.sby loop
gain_loop_value_SBY := dv/formal/gain/gain.sby loop_value
gain_codes_SBY := dv/formal/gain/gain.sby codes
gain_records_SBY := dv/formal/gain/gain.sby records
gain_cover_SBY := dv/formal/gain/gain.sby cover

# The proofs against the deliberate test bugs, outside make formal
.PHONY: formal-gain-planted
formal-gain-planted:
	BUILD=$(BUILD) dv/formal/gain/planted.sh
