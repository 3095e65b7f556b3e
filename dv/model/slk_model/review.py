"""Checks of the design review cases against the stimulus truth and the specification's rules."""

import json
import os

from . import block
from . import files
from . import spec

# Largest shift of a riding pulse's time stamp from the same pulse alone, in samples (a third
# of the 1.5 ns walk that a CFD from the long-term baseline gave)
RIDING_TIMING_BOUND = 0.25

# Largest distance of BASELINE_STATUS from the true lane level, in LSB: four times the
# estimator noise at 4 LSB rms and BL_SHIFT 6, below the 2.4 LSB bias of an unmasked slow tail
BASELINE_BOUND = 1.5

# Clocks within which the baseline must reach a DC step
STEP_FOLLOW_CLOCKS = 8000

# Shortest lead of a small pulse after which the larger pulse must be flagged
STRICT_SEPARATION = 12

# Record time stamp against the truth arrival: the CFD point lies a few samples after it
ARRIVAL_WINDOW = (-2.0, 8.0)


def log(text):
    print(f"review: {text}", flush=True)


class Review:
    def __init__(self, checker, meta):
        self.checker = checker
        self.report = checker.report
        self.meta = meta
        self.model = checker.model
        self.segment = self.model.segments[-1]
        self.records = files.read_records(checker.path("records.txt"))[-1] if os.path.exists(
            checker.path("records.txt")) else []
        self.truth = files.read_truth(checker.path("truth.json")) or []
        self.reads = self.logged_reads()

    def error(self, text):
        self.report.error(f"review: {text}")

    def logged_reads(self):
        """(read clock, address, data) of every read of the last segment."""
        reads = files.read_apb(self.checker.path("apb.txt"))
        issued = []
        for segment in self.model.segments:
            for start, _op, args, _line in segment.reads:
                issued.append((segment, start, args[0]))
        rows = []
        for (segment, start, address), read in zip(issued, reads):
            if segment is self.segment and not read["error"]:
                rows.append((start + 2, address, read["data"]))
        return rows

    def pulses(self, channel):
        return [row for row in self.truth if row["channel"] == channel]

    def record_for(self, channel, arrival, now_offset=0):
        """The channel's record whose time stamp lies just after a truth arrival."""
        for record in self.records:
            if record["channel"] != channel:
                continue
            position = record["ts"] - now_offset + record["frac"] / 64.0 - arrival
            if ARRIVAL_WINDOW[0] <= position <= ARRIVAL_WINDOW[1]:
                return record, position
        return None, None

    def model_record(self, record):
        for item in self.segment.records:
            if item["channel"] == record["channel"] and item["ts"] == record["ts"]:
                return item
        return None

    def last_counters(self, channel):
        values = {}
        for _clock, address, data in self.reads:
            kind = block.decode(address)
            if kind and kind[0] == "counter" and kind[1] == channel:
                name = next(key for key, value in spec.COUNTER_OFFSETS.items() if value == kind[2])
                values[name] = data
        return values

    # R1: pulses on a tail and in an undershoot
    def local_level(self):
        for channel, where in ((0, "on a tail"), (1, "in an undershoot")):
            rows = self.pulses(channel)
            large = [row["arrival"] for row in rows if row["amplitude"] > 5000]
            riding = []
            lone = []
            for row in rows:
                if row["amplitude"] > 5000:
                    continue
                record, position = self.record_for(channel, row["arrival"])
                behind = any(0 < row["arrival"] - arrival < 400 for arrival in large)
                if record is None:
                    self.error(f"channel {channel}: no record for the 1,000 LSB pulse at {row['arrival']:.2f} "
                               f"({'riding' if behind else 'alone'})")
                    continue
                (riding if behind else lone).append((row["arrival"], position))
            if not lone or not riding:
                self.error(f"channel {channel}: {len(riding)} riding and {len(lone)} lone pulses recorded")
                continue
            reference = sum(position for _arrival, position in lone) / len(lone)
            worst = 0.0
            for arrival, position in riding:
                shift = position - reference
                worst = max(worst, abs(shift))
                log(f"channel {channel} pulse {where} at {arrival:.2f}: time stamp {shift * 2000:+.0f} ps "
                    f"from the lone pulses")
                if abs(shift) > RIDING_TIMING_BOUND:
                    self.error(f"channel {channel} pulse {where} at {arrival:.2f} moved by {shift:.3f} samples, "
                               f"bound {RIDING_TIMING_BOUND}")
            log(f"channel {channel}: {len(riding)} pulses {where} recorded, largest shift {worst * 2000:.0f} ps")
        ramps = [record for record in self.records if record["channel"] == 2]
        if ramps:
            self.error(f"channel 2: {len(ramps)} records from ramps that never cross")
        log(f"channel 2: {len(self.meta['ramps'])} ramps, no record, REJECTED checked by the read")

    # R2: sync edge mid-run and while stopped
    def sync_mid_run(self):
        value = self.meta["load_value"]
        edge = self.meta["load_edge"]
        matched = 0
        first_after = None
        for record in self.records:
            rows = self.pulses(record["channel"])
            found = False
            for row in rows:
                offset = value - edge if row["arrival"] > edge else 0
                position = record["ts"] - offset + record["frac"] / 64.0 - row["arrival"]
                if ARRIVAL_WINDOW[0] <= position <= ARRIVAL_WINDOW[1]:
                    found = True
                    if offset and first_after is None:
                        first_after = (record, row)
                    break
            if found:
                matched += 1
            else:
                self.error(f"channel {record['channel']} ts {record['ts']}: time stamp fits no pulse on the "
                           f"time base with one load at the stopped edge")
        log(f"{matched} of {len(self.records)} records fit the time base: no load at the running edge, "
            f"one load of 0x{value:x} at clock {edge}")
        if first_after is None:
            self.error("no record after the load")
        else:
            record, row = first_after
            log(f"first record after the load: channel {record['channel']} ts {record['ts']} for the pulse "
                f"at clock {row['arrival']:.2f}")

    # R8 and R11: single pulses, pairs and a small pulse below the threshold
    def pileup_shapes(self):
        counts = {0: [0, 0], 1: [0, 0], 2: [0, 0]}
        for channel in (0, 1, 2):
            rows = self.pulses(channel)
            for row in rows:
                if channel == 1 and row["amplitude"] < 5000:
                    continue
                if channel == 2 and row["amplitude"] < 100:
                    continue
                record, _position = self.record_for(channel, row["arrival"])
                if record is None:
                    self.error(f"channel {channel}: no record for the pulse at {row['arrival']:.2f}")
                    continue
                counts[channel][0] += 1
                if channel == 0:
                    flagged = record["flags"] & spec.PILEUP_FLAGS
                    if flagged:
                        self.error(f"channel 0: lone 8,000 LSB pulse at {row['arrival']:.2f} flagged "
                                   f"{spec.flag_names(record['flags'])}")
                elif channel == 1:
                    flagged = record["flags"] & spec.PILEUP_FLAGS
                    if not flagged:
                        self.error(f"channel 1: 8,000 + 800 LSB at 20 ns, pulse at {row['arrival']:.2f} "
                                   f"not flagged")
                else:
                    small = [item for item in rows if item.get("pair") == row.get("pair") and item is not row]
                    separation = row["arrival"] - small[0]["arrival"] if small else float("nan")
                    flagged = record["flags"] & spec.FLAG_PILEUP
                    log(f"channel 2: 60 LSB pulse {separation:.0f} samples ahead, flags "
                        f"{spec.flag_names(record['flags'])}")
                    # At 9 samples the large edge can rise inside the small pulse's negative lobe,
                    # and whether a second negative lobe forms depends on the noise
                    if not flagged and separation >= STRICT_SEPARATION:
                        self.error(f"channel 2: 600 LSB pulse at {row['arrival']:.2f}, 60 LSB {separation:.0f} "
                                   f"samples ahead, PILEUP not set")
                if flagged:
                    counts[channel][1] += 1
        log(f"channel 0: {counts[0][1]} of {counts[0][0]} lone pulses flagged (expected none)")
        log(f"channel 1: {counts[1][1]} of {counts[1][0]} pairs flagged (expected all)")
        log(f"channel 2: {counts[2][1]} of {counts[2][0]} with a small pulse ahead flagged PILEUP "
            f"(expected all from {STRICT_SEPARATION} samples on)")

    # R12: live and dead time, polarity changes
    def polarity_live(self):
        for channel, wanted in self.meta["enabled_clocks"].items():
            values = self.last_counters(int(channel))
            live = values.get("LIVE_LO", 0) | values.get("LIVE_HI", 0) << 32
            dead = values.get("DEAD_LO", 0) | values.get("DEAD_HI", 0) << 32
            log(f"channel {channel}: LIVE {live} + DEAD {dead} = {live + dead}, enabled clocks {wanted}")
            if live + dead != wanted:
                self.error(f"channel {channel}: LIVE + DEAD = {live + dead}, enabled clocks {wanted}")
            least = {"0": 2 * spec.WARMUP_CLOCKS, "1": spec.WARMUP_CLOCKS}.get(channel, 0)
            if dead < least:
                self.error(f"channel {channel}: DEAD {dead} below its {least} warm-up clocks")
        level = self.meta["levels"]["0"]
        copies = [copy for copy in self.segment.models[0].apply_copies]
        for clock, address, data in self.reads:
            kind = block.decode(address)
            if not kind or kind[0] != "status" or kind[2] != spec.CH_BASELINE_STATUS:
                continue
            inverted = sum(1 for copy in copies if copy < clock) % 2 == 1
            truth = spec.SAMPLE_MAX - level if inverted else level
            seen = data / 1024.0
            log(f"channel 0 clock {clock}: baseline {seen:.2f}, true level {truth:.1f}"
                f"{' (inverted)' if inverted else ''}")
            if abs(seen - truth) > 2 * BASELINE_BOUND:
                self.error(f"channel 0 clock {clock}: baseline {seen:.2f} against the level {truth:.1f}")

    # S1 and S2: the baseline against the generator's level
    def baseline_truth(self):
        step = self.meta.get("step")
        reached = None
        worst = {}
        for clock, address, data in self.reads:
            kind = block.decode(address)
            if not kind or kind[0] != "status" or kind[2] != spec.CH_BASELINE_STATUS:
                continue
            channel = kind[1]
            truth = self.meta["levels"][str(channel)]
            seen = data / 1024.0
            if step and channel == step["channel"] and clock >= step["at"]:
                truth += step["height"]
                if reached is None:
                    if abs(seen - truth) <= BASELINE_BOUND:
                        reached = clock
                        log(f"channel {channel}: baseline {seen:.2f} reaches the step to {truth:.1f} "
                            f"{clock - step['at']} clocks after it")
                    continue
            error = seen - truth
            worst[channel] = max(worst.get(channel, 0.0), abs(error))
            if abs(error) > BASELINE_BOUND:
                self.error(f"channel {channel} clock {clock}: baseline {seen:.3f} LSB, true level {truth:.1f}")
        for channel, value in sorted(worst.items()):
            log(f"channel {channel}: baseline within {value:.3f} LSB of the true level (bound {BASELINE_BOUND})")
        if step:
            if reached is None or reached - step["at"] > STEP_FOLLOW_CLOCKS:
                self.error(f"channel {step['channel']}: baseline did not reach the {step['height']:.0f} LSB step "
                           f"within {STEP_FOLLOW_CLOCKS} clocks")

    # S4: APPLY while an arm or a trigger is under way
    def apply_busy(self):
        written = self.meta["apply_written"]
        for channel, onset in self.meta["arm_onsets"].items():
            channel = int(channel)
            model = self.segment.models[channel]
            trigger = next((item for item in model.triggers if item["onset"] == onset), None)
            if trigger is None:
                self.error(f"channel {channel}: no trigger with onset {onset} in the model")
                continue
            copy = next((clock for clock in model.apply_copies if clock > written), None)
            record = next((item for item in self.records if item["channel"] == channel
                           and item["ts"] == trigger["reference"]), None)
            expected = next((item for item in self.segment.records if item["channel"] == channel
                             and item["ts"] == trigger["reference"]), None)
            log(f"channel {channel}: arm from sample {onset}, decision {trigger['end']}, APPLY complete in "
                f"{written}, copy in {copy}, event PRE {trigger['config']['pre']}")
            if trigger["config"]["pre"] != spec.default_config()["pre"]:
                self.error(f"channel {channel}: the model gives the event the new settings")
            if copy is None or copy <= trigger["end"] + spec.L_DEC:
                self.error(f"channel {channel}: the copy in {copy} does not wait for the trigger")
            if record is None or expected is None or expected.get("optional") or not expected.get("required"):
                self.error(f"channel {channel}: the event of onset {onset} is not compared exactly")

    # R4: second pulses on both gate edges
    def gate_edges(self):
        hits = set()
        for channel in range(4):
            model = self.segment.models[channel]
            triggers = [item for item in model.triggers if not item["lost"]]
            by_ts = {record["ts"]: record for record in self.records if record["channel"] == channel}
            for first, second in zip(triggers, triggers[1:]):
                if second["onset"] - first["onset"] > 400:
                    continue
                for event, other, edge in ((first, second, "end"), (second, first, "start")):
                    start = event["gate_start"]
                    last = start + event["config"]["long"] - 1
                    offset = other["onset"] - (last if edge == "end" else start)
                    inside = start <= other["onset"] <= last
                    record = by_ts.get(event["reference"])
                    if record is None:
                        self.error(f"channel {channel}: no record for onset {event['onset']}")
                        continue
                    seen = bool(record["flags"] & spec.FLAG_SECOND_TRIGGER)
                    log(f"channel {channel}: event onset {event['onset']} gate {start} to {last}, other onset "
                        f"{other['onset']} ({offset:+d} from the {edge}), SECOND_TRIGGER {int(seen)}, "
                        f"expected {int(inside)}")
                    if seen != inside:
                        self.error(f"channel {channel}: onset {other['onset']} {offset:+d} from the gate {edge} of "
                                   f"onset {event['onset']}: SECOND_TRIGGER {int(seen)}, rule gives {int(inside)}")
                    if -1 <= offset <= 1:
                        hits.add((edge, offset))
        wanted = {(edge, offset) for edge in ("end", "start") for offset in (-1, 0, 1)}
        for edge, offset in sorted(wanted - hits):
            self.error(f"no second pulse with its onset {offset:+d} from a gate {edge}")

    def run(self):
        name = self.meta["review"]
        log(f"case {name}")
        getattr(self, name)()


def run(checker):
    path = checker.path("case.json")
    if not os.path.exists(path):
        return
    with open(path) as handle:
        meta = json.load(handle)
    if "review" in meta:
        Review(checker, meta).run()
