#!/usr/bin/env bash
# Filter proofs against deliberate test bugs

set -euo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/formal/filter_planted
DEPTH=24
HERE=dv/formal/filter

# name, task, unit, text in the unit, text that replaces it
BUGS=(
  "extra_record|path|slk_filter_input.sv|record_done = beat \&\& s_axis_tlast \&\& frame_state_q == FRAME_SECOND;|record_done = beat \&\& s_axis_tlast \&\& frame_state_q != FRAME_FIRST;"
  "dropped_stored|path|slk_filter_output.sv|store = verdicts.valid \&\& !verdicts.drop;|store = verdicts.valid;"
  "head_sent_twice|path|slk_filter_output.sv|beat_index = valid_q ? next_index(read_index_q) : read_index_q;|beat_index = read_index_q;"
  "crosstalk_flag_moved|path|slk_filter_output.sv|CROSSTALK_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_CROSSTALK;|CROSSTALK_BIT = slk_pkg::REC_FLAGS_LSB + FLAG_VETOED;"
  "no_spare_entry|credit|slk_filter_output.sv|credit_t'(count_next) + credit_t'(pending_next) + credit_t'(1)|credit_t'(count_next) + credit_t'(pending_next)"
  "held_beat_free|credit|slk_filter_output.sv|pending_q + count_t'(credit.hold) - count_t'(credit.release_held)|pending_q - count_t'(credit.release_held)"
  "beat_moves_on_stall|master|slk_filter_output.sv|load = !valid_q|load = 1'b1"
  "gap_between_records|progress|slk_filter_output.sv|valid_next = valid_q ? count_q > count_t'(1) : count_q != '0;|valid_next = valid_q ? 1'b0 : count_q != '0;"
  "disabled_record_lost|judge|slk_filter_judge.sv|verdict_valid_q <= match_valid_q;|verdict_valid_q <= match_enabled_q;"
  "verdict_record_early|judge|slk_filter_judge.sv|verdict_record_q  <= match_record_q;|verdict_record_q  <= split_record_q;"
)

caught=0
missed=0
for bug in "${BUGS[@]}"; do
  IFS='|' read -r name task unit before after <<< "$bug"
  dir=$OUT/$name
  rm -rf "$dir" && mkdir -p "$dir"

  # Apply the bug to a copy of the unit
  if ! python3 - "rtl/$unit" "$dir/$unit" "$before" "$after" <<'PY'
import sys
source, target, before, after = sys.argv[1:]
def unescape(text):
    return text.replace("\\n", "\n").replace("\\&", "&")
before = unescape(before)
after = unescape(after)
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

  # Point the task at the copy, check its property alone from reset, and look for a trace
  python3 - "$HERE/filter.sby" "$dir/filter.sby" "$task" "$unit" "$dir" "$DEPTH" <<'PY'
import sys
source, target, task, unit, folder, depth = sys.argv[1:]
lines = []
for line in open(source).read().splitlines():
    if line.startswith(f"{task}: read_slang "):
        line = line.replace(f"{task}: read_slang ", f"{task}: read_slang -G CHECK_INVARIANTS=0 ", 1)
    elif line.startswith(f"{task}: depth ") or line == "~cover: mode prove":
        continue
    elif line.startswith(f"{task}: ") and line.split(": ", 1)[1].startswith(("smtbmc", "abc")):
        line = f"{task}: abc bmc3"
    elif line == f"rtl/{unit}":
        line = f"{folder}/{unit}"
    lines.append(line)
    if line == "[options]":
        lines += [f"{task}: mode bmc", f"{task}: depth {depth}"]
open(target, "w").write("\n".join(lines) + "\n")
PY
  echo "planted: $name on task $task"
  if sby -f -d "$dir/run" "$dir/filter.sby" "$task" > "$dir/sby.log" 2>&1; then
    echo "FAIL planted $name: the proof still passes (log $dir/sby.log)"
    missed=$((missed + 1))
  elif grep -q 'DONE (FAIL' "$dir/sby.log"; then
    echo "PASS planted $name: $(grep -m1 -o 'failed assertion.*' "$dir/sby.log")"
    caught=$((caught + 1))
  else
    echo "FAIL planted $name: no trace within $DEPTH clocks (log $dir/sby.log)"
    missed=$((missed + 1))
  fi
done

echo "planted: $caught caught, $missed missed"
[ "$missed" -eq 0 ]
