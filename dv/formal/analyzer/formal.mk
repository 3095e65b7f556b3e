# Multiplicity analyzer proofs, one entry per task

FORMAL += analyzer_history analyzer_gates analyzer_rossi analyzer_engines_cover
FORMAL += analyzer_histogram analyzer_histogram_cover
analyzer_history_SBY := dv/formal/analyzer/engines.sby history
analyzer_gates_SBY := dv/formal/analyzer/engines.sby gates
analyzer_rossi_SBY := dv/formal/analyzer/engines.sby rossi
analyzer_engines_cover_SBY := dv/formal/analyzer/engines.sby cover
analyzer_histogram_SBY := dv/formal/analyzer/histogram.sby forward
analyzer_histogram_cover_SBY := dv/formal/analyzer/histogram.sby cover

# The proofs against the deliberate test bugs, outside make formal
.PHONY: formal-analyzer-planted
formal-analyzer-planted:
	BUILD=$(BUILD) dv/formal/analyzer/planted.sh
