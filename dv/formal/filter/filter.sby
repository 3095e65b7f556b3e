# Filter proofs: the record path with a FIFO of 3 records, and the judge's pipeline

[tasks]
path
credit
master
progress
judge
cover

[options]
~cover: mode prove
path: depth 1
credit: depth 1
master: depth 1
judge: depth 5
cover: mode cover
cover: depth 24

[engines]
path: smtbmc bitwuzla
credit: smtbmc bitwuzla
master: smtbmc bitwuzla
judge: smtbmc bitwuzla
progress: abc pdr
cover: smtbmc yices

[script]
path: read_slang -G CHECK_CREDIT=0 -G CHECK_MASTER=0 -G CHECK_PROGRESS=0 --top slk_filter_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_credit_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_input.sv slk_filter_output.sv slk_filter_formal.sv
credit: read_slang -G CHECK_PATH=0 -G CHECK_MASTER=0 -G CHECK_PROGRESS=0 --top slk_filter_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_credit_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_input.sv slk_filter_output.sv slk_filter_formal.sv
master: read_slang -G CHECK_PATH=0 -G CHECK_CREDIT=0 -G CHECK_PROGRESS=0 --top slk_filter_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_credit_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_input.sv slk_filter_output.sv slk_filter_formal.sv
progress: read_slang -G CHECK_INVARIANTS=0 -G CHECK_PATH=0 -G CHECK_CREDIT=0 -G CHECK_MASTER=0 --top slk_filter_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_credit_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_input.sv slk_filter_output.sv slk_filter_formal.sv
judge: read_slang --top slk_filter_judge_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_judge.sv slk_filter_judge_formal.sv
cover: read_slang -G CHECK_PATH=0 -G CHECK_CREDIT=0 -G CHECK_MASTER=0 -G CHECK_PROGRESS=0 -G CHECK_INVARIANTS=0 -G CHECK_COVER=1 --top slk_filter_formal slk_pkg.sv slk_filter_pkg.sv slk_filter_config_if.sv slk_filter_record_if.sv slk_filter_verdict_if.sv slk_filter_credit_if.sv slk_filter_count_if.sv slk_filter_status_if.sv slk_filter_input.sv slk_filter_output.sv slk_filter_formal.sv
~judge: prep -top slk_filter_formal
judge: prep -top slk_filter_judge_formal
# Turn the FIFO and queue arrays into flops, which the witness writer needs
memory_map
opt -fast

[files]
rtl/slk_pkg.sv
rtl/slk_filter_pkg.sv
rtl/slk_filter_config_if.sv
rtl/slk_filter_record_if.sv
rtl/slk_filter_verdict_if.sv
rtl/slk_filter_credit_if.sv
rtl/slk_filter_count_if.sv
rtl/slk_filter_status_if.sv
rtl/slk_filter_input.sv
rtl/slk_filter_judge.sv
rtl/slk_filter_output.sv
dv/formal/filter/slk_filter_formal.sv
dv/formal/filter/slk_filter_judge_formal.sv
