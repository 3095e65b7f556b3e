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
# leaves the whole ladder of stages out of its search. gatesyn packs the stages
# of a large design with gzip, and eqcheck refuses bytes behind the gzip member,
# so a packed stage is repacked whole, boxes included. Its header is kept but
# for the time field, where gatesyn gives the length that eqcheck reads back.
# That length grows by the boxes, and eqcheck leaves out a stage whose length
# differs from it.
if [ -d "$work/in/stages" ] && [ -s "$work/in/ref.v.boxes" ]; then
  for stage in "$work/in/stages"/*.v; do
    if [ "$(head -c 2 "$stage" | od -An -tx1 | tr -d ' ')" = 1f8b ]; then
      python3 - "$stage" "$work/in/ref.v.boxes" <<'REPACK' || { echo "FAIL equivalence $top: cannot repack $stage"; exit 1; }
import struct
import sys
import zlib

stage, boxes = sys.argv[1], sys.argv[2]
data = open(stage, "rb").read()
flags = data[3]
end = 10
if flags & 4:
    end += 2 + struct.unpack("<H", data[end:end + 2])[0]
for bit in (8, 16):
    if flags & bit:
        end = data.index(b"\0", end) + 1
header = bytearray(data[:end])
if flags & 2:
    header[3] = flags & ~2
    end += 2
boxes_text = open(boxes, "rb").read()
length = struct.unpack("<I", data[4:8])[0] + len(boxes_text)
header[4:8] = struct.pack("<I", length & 0xFFFFFFFF)
unpack = zlib.decompressobj(-15)
text = unpack.decompress(data[end:]) + unpack.flush()
if not unpack.eof or len(unpack.unused_data) != 8:
    sys.exit(f"{stage}: not one whole gzip member")
text += boxes_text
pack = zlib.compressobj(1, zlib.DEFLATED, -15)
body = pack.compress(text) + pack.flush()
trailer = struct.pack("<II", zlib.crc32(text) & 0xFFFFFFFF, len(text) & 0xFFFFFFFF)
open(stage, "wb").write(bytes(header) + body + trailer)
REPACK
    else
      cat "$work/in/ref.v.boxes" >> "$stage"
    fi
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
