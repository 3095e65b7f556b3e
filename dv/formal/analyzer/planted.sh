#!/usr/bin/env bash
# Analyzer proofs against deliberate test bugs

set -euo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/formal/planted
DEPTH=32
HERE=dv/formal/analyzer

# name, proof file, task, unit, text in the unit, text that replaces it
BUGS=(
  "full_late|engines.sby|history|slk_analyzer_history.sv|backlog_q[reader] >= HISTORY_PTR_W'(DEPTH)|backlog_q[reader] > HISTORY_PTR_W'(DEPTH)"
  "read_during_write|engines.sby|history|slk_analyzer_history.sv|    if (write) begin\n      grant = '0;|    if (1'b0) begin\n      grant = '0;"
  "tap_past_trigger|engines.sby|gates|slk_analyzer_gates.sv|&& !at_trigger[tap] && |&& "
  "one_histogram|engines.sby|gates|slk_analyzer_gates.sv|(ra_done \&\& a_done))|(ra_done \|\| a_done))"
  "rossi_early_done|engines.sby|rossi|slk_analyzer_rossi.sv|(fire \&\& remaining == '0)|fire"
  "older_write_lost|histogram.sby|forward|slk_analyzer_histogram.sv|stage2_hit_older_q <= last_write_valid_q|stage2_hit_older_q <= 1'b0"
)

caught=0
missed=0
for bug in "${BUGS[@]}"; do
  IFS='|' read -r name proof task unit before after <<< "$bug"
  dir=$OUT/$name
  rm -rf "$dir" && mkdir -p "$dir"

  # Apply the bug to a copy of the unit
  if ! python3 - "rtl/$unit" "$dir/$unit" "$before" "$after" <<'PY'
import sys
source, target, before, after = sys.argv[1:]
before = before.replace("\\n", "\n").replace("\\&", "&").replace("\\|", "|")
after = after.replace("\\n", "\n").replace("\\&", "&").replace("\\|", "|")
text = open(source).read()
if text.count(before) != 1:
    sys.exit(f"{source}: the text to change is found {text.count(before)} times")
open(target, "w").write(text.replace(before, after))
PY
  then
    echo "FAIL planted $name: could not apply"
    missed=$((missed + 1))
    continue
  fi

  # Point the proof at the copy and look for a trace from reset
  sed -e "s|^rtl/$unit\$|$dir/$unit|" -e "s|mode prove|mode bmc|" -e "s|depth 4\$|depth $DEPTH|" \
    "$HERE/$proof" > "$dir/$proof"
  echo "planted: $name on task $task"
  if sby -f -d "$dir/run" "$dir/$proof" "$task" > "$dir/sby.log" 2>&1; then
    echo "FAIL planted $name: the proof still passes (log $dir/sby.log)"
    missed=$((missed + 1))
  elif grep -q 'DONE (FAIL' "$dir/sby.log"; then
    echo "PASS planted $name: $(grep -m1 -o 'Assert failed.*' "$dir/sby.log")"
    caught=$((caught + 1))
  else
    echo "FAIL planted $name: no trace within $DEPTH clocks (log $dir/sby.log)"
    missed=$((missed + 1))
  fi
done

echo "planted: $caught caught, $missed missed"
[ "$missed" -eq 0 ]
