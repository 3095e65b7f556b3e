"""Figures of merit from the RTL's records: python -m slk_model.measure <case> <casedir>."""

import argparse
import bisect
import json
import os
import sys

import numpy as np

from . import block
from . import check
from . import double
from . import files
from . import spec

TARGETS = {
    "class_agreement": 0.995,
    "pileup_efficiency": 0.95,
    "false_pileup": 0.005,
    "timing_rms_ps": 120.0,
}
PS_PER_SAMPLE = 2000.0


def log(text):
    print(f"measure: {text}", flush=True)


class Result:
    def __init__(self):
        self.missed = 0
        self.failed = 0

    def target(self, name, value, limit, passed, unit=""):
        verdict = "PASS" if passed else "MISS"
        if not passed:
            self.missed += 1
        log(f"{verdict} {name}: {value}{unit} (target {limit})")


def load(casedir):
    data, valid, over = files.read_stim(os.path.join(casedir, "stim.hex"))
    commands = files.read_commands(os.path.join(casedir, "cmds.txt"))
    model = block.BlockModel(data, valid, over, commands, verbose=False).run()
    segments = files.read_records(os.path.join(casedir, "records.txt"))
    truth = files.read_truth(os.path.join(casedir, "truth.json")) or []
    meta_path = os.path.join(casedir, "case.json")
    meta = json.load(open(meta_path)) if os.path.exists(meta_path) else {}
    return model, segments, truth, meta


def truth_by_channel(truth):
    table = {}
    for row in truth:
        table.setdefault(row["channel"], []).append(row)
    for rows in table.values():
        rows.sort(key=lambda row: row["arrival"])
    return table


def nearest_pulse(rows, arrivals, time_stamp):
    """Truth pulse whose light starts within a few samples before the time stamp."""
    index = bisect.bisect_right(arrivals, time_stamp + 1.0) - 1
    if index >= 0 and time_stamp - arrivals[index] <= 6.0:
        return rows[index]
    return None


def isolated(rows, arrivals, pulse, before=260, after=260):
    low = bisect.bisect_left(arrivals, pulse["arrival"] - before)
    high = bisect.bisect_right(arrivals, pulse["arrival"] + after)
    return high - low == 1


def matched_events(model, segment_records):
    """RTL records joined with the model record of the same channel and time stamp."""
    pairs = []
    for segment, rtl in zip(model.segments, segment_records):
        by_key = {(record["channel"], record["ts"]): record for record in segment.records}
        for record in rtl:
            expected = by_key.get((record["channel"], record["ts"]))
            pairs.append((segment, record, expected))
    return pairs


def measure_exactness(casedir, model, result):
    report = check.Report(limit=20)
    check.Checker(casedir, report, model).run()
    result.target("exactness (bit-exact with the fixed-point model)", report.errors, "0 mismatches",
                  report.errors == 0, " mismatches")


def measure_class(model, segments, truth, result):
    table = truth_by_channel(truth)
    arrivals = {ch: [row["arrival"] for row in rows] for ch, rows in table.items()}
    agree = 0
    total = 0
    for segment, record, expected in matched_events(model, segments):
        if expected is None or record["flags"] & spec.PILEUP_FLAGS:
            continue
        rows = table.get(record["channel"], [])
        pulse = nearest_pulse(rows, arrivals.get(record["channel"], []), record["ts"])
        if pulse is None or not isolated(rows, arrivals[record["channel"]], pulse):
            continue
        event = expected["event"]
        bank = record["bank"]
        lookup_clock = event["trigger"]["last_gate"] + spec.L_LOOK + 8
        base = block.value_at(segment.bin_base, lookup_clock)

        def threshold(index):
            word = model.threshold_word(segment, bank, index, lookup_clock + block.PROCESSOR_SPREAD)
            return (0, 0) if word is None else (word & 0xFFFF, word >> 16)

        _active, valid = model.bank_state(segment, lookup_clock)
        reference, ratio = double.classify(event, base, threshold, valid)
        total += 1
        if reference == record["class"]:
            agree += 1
        else:
            shown = f"{ratio * 65536:.1f}" if ratio is not None else "-"
            log(f"disagreement: channel {record['channel']} ts {record['ts']} amplitude "
                f"{pulse['amplitude']:.0f} {pulse['kind']}: RTL {spec.CLASS_NAMES[record['class']]} "
                f"(ratio {record['ratio']}, bin {record['bin']}), double {spec.CLASS_NAMES[reference]} "
                f"(ratio {shown})")
    share = agree / total if total else 0.0
    result.target("class agreement with the double-precision model", f"{100 * share:.2f} % of {total}",
                  ">= 99.5 %", total > 0 and share >= TARGETS["class_agreement"])


def measure_pileup_pairs(model, segments, truth, result):
    pairs = {}
    for row in truth:
        if row.get("pair") is not None:
            pairs.setdefault((row["channel"], row["pair"]), []).append(row)
    flagged = 0
    counted = 0
    unheld = 0
    records = [(segment, record, expected) for segment, record, expected in matched_events(model, segments)
               if expected is not None]
    by_channel = {}
    for item in records:
        by_channel.setdefault(item[1]["channel"], []).append(item)
    for (ch, _pair), members in pairs.items():
        if len(members) != 2:
            continue
        first, second = sorted(member["arrival"] for member in members)
        holders = []
        for _segment, record, expected in by_channel.get(ch, []):
            trigger = expected["event"]["trigger"]
            start = trigger["gate_start"]
            end = start + trigger["config"]["long"] - 1
            if start <= first and second <= end + 1:
                holders.append(record)
        if not holders:
            unheld += 1
            continue
        counted += 1
        if all(record["flags"] & spec.PILEUP_FLAGS for record in holders):
            flagged += 1
    share = flagged / counted if counted else 0.0
    log(f"{unheld} pairs lie in no record's gate and are not counted")
    result.target("pile-up efficiency (pairs >= 20 ns, up to 10:1)", f"{100 * share:.2f} % of {counted}",
                  ">= 95 %", counted > 0 and share >= TARGETS["pileup_efficiency"])


def measure_false_pileup(model, segments, truth, result):
    table = truth_by_channel(truth)
    arrivals = {ch: [row["arrival"] for row in rows] for ch, rows in table.items()}
    flagged = 0
    total = 0
    for _segment, record, _expected in matched_events(model, segments):
        rows = table.get(record["channel"], [])
        pulse = nearest_pulse(rows, arrivals.get(record["channel"], []), record["ts"])
        if pulse is None or not 100 <= pulse["amplitude"] <= 8000:
            continue
        if not isolated(rows, arrivals[record["channel"]], pulse):
            continue
        total += 1
        if record["flags"] & spec.PILEUP_FLAGS:
            flagged += 1
    share = flagged / total if total else 1.0
    result.target("false pile-up on single pulses 100 to 8,000 LSB", f"{100 * share:.3f} % of {total}",
                  "<= 0.5 %", total > 0 and share <= TARGETS["false_pileup"])


def measure_timing(model, segments, truth, meta, result):
    table = truth_by_channel(truth)
    arrivals = {ch: [row["arrival"] for row in rows] for ch, rows in table.items()}
    split = meta.get("identity_from")
    groups = {"loaded table": [], "identity table": []}
    for _segment, record, _expected in matched_events(model, segments):
        rows = table.get(record["channel"], [])
        pulse = nearest_pulse(rows, arrivals.get(record["channel"], []), record["ts"])
        if pulse is None or pulse["amplitude"] < 500 or record["flags"] & spec.PILEUP_FLAGS:
            continue
        error = record["ts"] + record["frac"] / 64.0 - pulse["arrival"]
        name = "identity table" if split is not None and record["ts"] >= split else "loaded table"
        groups[name].append(error)
    for name, errors in groups.items():
        if not errors:
            continue
        values = np.array(errors)
        rms = float(np.std(values - values.mean())) * PS_PER_SAMPLE
        text = f"{rms:.1f} ps rms over {len(values)} pulses, mean offset {values.mean() * PS_PER_SAMPLE:.0f} ps"
        if name == "loaded table":
            result.target(f"time-stamp error, {name}", text, "<= 120 ps", rms <= TARGETS["timing_rms_ps"])
        else:
            log(f"time-stamp error, {name} (reported only): {text}")


def final_counters(casedir, model):
    """Counter values of the last snapshot of the last segment, by channel."""
    reads = files.read_apb(os.path.join(casedir, "apb.txt"))
    segment = model.segments[-1]
    values = {}
    for read in reads:
        kind = block.decode(read["address"])
        if kind and kind[0] == "counter" and not read["error"]:
            name = next(key for key, value in spec.COUNTER_OFFSETS.items() if value == kind[2])
            values.setdefault(kind[1], {})[name] = read["data"]
    return values


def measure_rate(casedir, model, segments, result, stalled):
    counters = final_counters(casedir, model)
    lost = sum(values.get("LOST", 0) for values in counters.values())
    dropped = sum(values.get("DROPPED", 0) for values in counters.values())
    expected = sum(len(segment.records) for segment in model.segments)
    seen = sum(len(rtl) for rtl in segments)
    if not stalled:
        result.target("no event lost at 16 x 1 Mcps with TREADY 50 %", f"LOST {lost}, DROPPED {dropped}",
                      "0", lost == 0 and dropped == 0 and seen == expected)
    else:
        result.target("every event lost under a stall counted", f"{expected - seen} missing, DROPPED {dropped}, "
                      f"LOST {lost}", "missing = DROPPED + model-predicted LOST",
                      expected - seen == dropped)
    worst = 0
    for ch, values in counters.items():
        if "LIVE_LO" not in values:
            continue
        live = values["LIVE_LO"] | values.get("LIVE_HI", 0) << 32
        channel = model.segments[-1].models[ch]
        model_live = int(sum(channel.live))
        gates = len(channel.triggers) + len(channel.rejects)
        difference = abs(live - model_live)
        worst = max(worst, difference / max(gates, 1))
    result.target("live time against the model", f"{worst:.2f} clocks per gate at worst",
                  "<= 1 clock per gate", worst <= 1.0)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Measure the figures of merit of a case")
    parser.add_argument("case")
    parser.add_argument("casedir")
    args = parser.parse_args(argv)
    result = Result()
    try:
        model, segments, truth, meta = load(args.casedir)
    except (OSError, ValueError) as problem:
        print(f"FAIL measure {args.case}: {problem}", flush=True)
        return 1
    log(f"{args.case}: {sum(len(rtl) for rtl in segments)} records, {len(truth)} pulses in the truth")
    measure_exactness(args.casedir, model, result)
    if args.case in ("rate", "stall"):
        measure_rate(args.casedir, model, segments, result, args.case == "stall")
    elif args.case == "class_agreement":
        measure_class(model, segments, truth, result)
    elif args.case == "pileup_pairs":
        measure_pileup_pairs(model, segments, truth, result)
    elif args.case == "pileup_single":
        measure_false_pileup(model, segments, truth, result)
    elif args.case == "timing":
        measure_timing(model, segments, truth, meta, result)
    else:
        log(f"no figure of merit for case {args.case} beyond exactness")
    if result.missed:
        print(f"FAIL measure {args.case}: {result.missed} targets missed", flush=True)
        return 1
    print(f"PASS measure {args.case}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
