#!/bin/bash
# Equivalence of a routed netlist with its RTL
#
# usage: equivalence.sh TOP WORK NETLIST STAGES "LIBS" "BOXES" "PARAMS" SOURCES..
# The checker refuses inputs in its working folder and paths through links,
# so the inputs are copied one folder below WORK and it runs from there.
set -u -o pipefail

top=$1
work=$2
netlist=$3
stages=$4
libs=$5
boxes=$6
params=$7
shift 7

rm -rf "$work"
mkdir -p "$work/in"
work=$(realpath "$work")

# Copy the routed netlist and the synthesis stages
echo "equivalence: $top"
cp "$netlist" "$work/in/routed.v" || exit 1
if [ -d "$stages" ]; then
  cp -r "$stages" "$work/in/stages"
fi

# Write the reference with the macros as boxes
ref_options=(--top "$top" --ignore-assertions -o "$work/in/ref.v" --findings "$work/in/ref.findings")
for box in $boxes; do
  ref_options+=(--blackbox "$box")
done
for param in $params; do
  ref_options+=(-G "$param")
done
if ! gatesyn ref "${ref_options[@]}" "$@" > "$work/ref.log" 2>&1; then
  tail -20 "$work/ref.log"
  echo "FAIL equivalence $top: no reference"
  exit 1
fi

# Give the stages the macro boxes
# The stages instantiate the macros without defining them, and eqcheck then
# leaves the whole ladder of stages out of its search.
if [ -d "$work/in/stages" ] && [ -s "$work/in/ref.v.boxes" ]; then
  for stage in "$work/in/stages"/*.v; do
    cat "$work/in/ref.v.boxes" >> "$stage"
  done
fi

# Show the findings beyond names; the proof keeps every x of the reference free
grep -Ev '^(wire|memory|module|file|box) ' "$work/in/ref.findings" | sed 's/^/equivalence: finding: /'

# Write the job: cell libraries only, since the macros are boxes
lib_list=""
for lib in $libs; do
  lib_list="$lib_list${lib_list:+, }'$lib'"
done
hints=""
[ -d "$work/in/stages" ] && hints="hints: ['in/stages']"
cat > "$work/job.yaml" <<JOB
input_paths:
  - ['in/ref.v', 'in/ref.v.boxes']
  - ['in/routed.v', 'in/ref.v.boxes']
verilog_design1_top: '$top'
verilog_design2_top: '$top'
liberty_files: [$lib_list]
mode: replace
golden_x: free
coarse_cells: true
clock: ['clk']
$hints
report_json: 'report.json'
log_file: 'eqcheck.log'
budget_wall_s: 3600
JOB

# Run the proof; only exit 0 passes
cd "$work" || exit 1
start=$(date +%s)
eqcheck --config job.yaml > run.log 2>&1
status=$?
grep -h 'Verdict:' run.log | sed 's/^.*\] //' > verdict.txt
echo "equivalence: $top exit $status in $(($(date +%s) - start)) s: $(cut -c1-160 verdict.txt)"
if [ $status -ne 0 ]; then
  echo "FAIL equivalence $top (exit $status, log $work/run.log)"
  exit 1
fi
echo "PASS equivalence $top"
