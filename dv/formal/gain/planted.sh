#!/usr/bin/env bash
# Gain engine proofs against deliberate test bugs

set -euo pipefail

BUILD=${BUILD:-build}
OUT=$BUILD/formal/gain_planted
DEPTH=56
HERE=dv/formal/gain

# name, task, engine, unit, text in the unit, text that replaces it
BUGS=(
  "update_after_stop|updates|abc bmc3|slk_gain_tracker.sv|assign update.valid = update_valid_q \&\& settings.tracking[update_channel_q];|assign update.valid = update_valid_q;"
  "guard_fire_sends|updates|abc bmc3|slk_gain_tracker_channel.sv|send = acting \&\& !lost;|send = acting;"
  "write_after_stop|loop|abc bmc3|slk_gain_loop.sv|loop_write   = valid_q6 \&\& settings.tracking[channel_q6];|loop_write   = valid_q6;"
  "polarity_ignored|loop_value|abc bmc3|slk_gain_loop.sv|raise_q4 <= negative_q3 ^ settings.global_settings.polarity;|raise_q4 <= negative_q3;"
  "step_unlimited|codes|abc bmc3|slk_gain_loop.sv|step_q4 <= shifted_q3 < settings.global_settings.max_step ? shifted_q3\n        : settings.global_settings.max_step;|step_q4 <= shifted_q3;"
  "no_raise_clamp|codes|abc bmc3|slk_gain_loop.sv|clamp = sum_q5 > \$signed({2'b00, bound_q5});|clamp = 1'b0;"
  "host_write_silent|codes|abc bmc3|slk_gain_loop.sv|strobe_q[channel] <= host_write_channel[channel]\n|strobe_q[channel] <= 1'b0\n"
  "skip_counted_twice|records|abc bmc3|slk_gain_tracker.sv|out_of_window_q <= hit_valid_q \&\& skip == '0 \&\& |out_of_window_q <= hit_valid_q \&\& "
)

caught=0
missed=0
for bug in "${BUGS[@]}"; do
  IFS='|' read -r name task engine unit before after <<< "$bug"
  dir=$OUT/$name
  rm -rf "$dir" && mkdir -p "$dir"

  # Apply the bug to a copy of the unit
  if ! python3 - "rtl/$unit" "$dir/$unit" "$before" "$after" <<'PY'
import sys
source, target, before, after = sys.argv[1:]
def unescape(text):
    return text.replace("\\n", "\n").replace("\\&", "&").replace("\\|", "|").replace("\\$", "$")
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

  # Point the proof at the copy and look for a trace from reset
  sed -e "s|^rtl/$unit\$|$dir/$unit|" -e "s|mode prove|mode bmc|" -e "s|depth 16\$|depth $DEPTH|" \
    -e "s|^~cover: smtbmc bitwuzla\$|~cover: $engine|" "$HERE/gain.sby" > "$dir/gain.sby"
  echo "planted: $name on task $task with $engine"
  if sby -f -d "$dir/run" "$dir/gain.sby" "$task" > "$dir/sby.log" 2>&1; then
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
