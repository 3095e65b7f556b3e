# Filter proofs, one entry per task

FORMAL += filter_path filter_credit filter_master filter_progress filter_judge filter_cover
filter_path_SBY := dv/formal/filter/filter.sby path
filter_credit_SBY := dv/formal/filter/filter.sby credit
filter_master_SBY := dv/formal/filter/filter.sby master
filter_progress_SBY := dv/formal/filter/filter.sby progress
filter_judge_SBY := dv/formal/filter/filter.sby judge
filter_cover_SBY := dv/formal/filter/filter.sby cover

# The proofs against the deliberate test bugs, outside make formal
.PHONY: formal-filter-planted
formal-filter-planted:
	BUILD=$(BUILD) dv/formal/filter/planted.sh
