"""Compare the testbench logs of a case with the model: python -m slk_model.check <casedir>."""

import argparse
import bisect
import json
import os
import sys

import numpy as np

from . import block
from . import channel as channel_model
from . import files
from . import review
from . import spec

OUTPUT_LAG = (2, 1)
READ_CLOCK = 2
IDLE_MARGIN = 64
SAMPLE_COUNTER_LAG = block.STATUS_LAG


class Report:
    def __init__(self, limit=200):
        self.errors = 0
        self.limit = limit
        self.notes = []

    def error(self, text):
        self.errors += 1
        if self.errors <= self.limit:
            print(f"check: MISMATCH {text}", flush=True)
        elif self.errors == self.limit + 1:
            print("check: further mismatches not printed", flush=True)

    def info(self, text):
        print(f"check: {text}", flush=True)

    def note(self, text):
        self.notes.append(text)
        print(f"check: note: {text}", flush=True)


def describe(record):
    return f"channel {record['channel']} ts {record['ts']} frac {record['frac']}"


def field_text(name, value):
    if name == "flags":
        return f"0x{value:04x} ({spec.flag_names(value)})"
    if name == "class":
        return spec.CLASS_NAMES[value]
    return str(value)


def compare_fields(actual, expected, ignore=()):
    return [name for name in spec.RECORD_FIELDS if name not in ignore and name != "flags" and actual[name] != expected[name]] + (
        ["flags"] if "flags" not in ignore and actual["flags"] != expected["flags"] else [])


class Checker:
    def __init__(self, casedir, report, model=None):
        self.casedir = casedir
        self.report = report
        self.model = model

    def path(self, name):
        return os.path.join(self.casedir, name)

    def run(self):
        report = self.report
        for name in ("stim.hex", "cmds.txt", "records.txt", "apb.txt"):
            if not os.path.exists(self.path(name)):
                report.error(f"{name} is missing in {self.casedir}")
                return
        data, valid, over = files.read_stim(self.path("stim.hex"))
        commands = files.read_commands(self.path("cmds.txt"))
        report.info(f"{data.shape[1]} stimulus lines, {len(commands)} commands")
        if self.model is None:
            self.model = block.BlockModel(data, valid, over, commands).run()
        for segment in self.model.segments:
            for text in segment.notes:
                report.note(text)
        rtl_segments = files.read_records(self.path("records.txt"))
        reads = files.read_apb(self.path("apb.txt"))
        segments = self.model.segments
        if len(rtl_segments) > len(segments):
            report.error(f"records.txt has {len(rtl_segments)} reset segments, the case has {len(segments)}")
        while len(rtl_segments) < len(segments):
            rtl_segments.append([])
        self.dropped = []
        for segment, rtl in zip(segments, rtl_segments):
            self.check_records(segment, rtl)
        self.check_reads(reads)
        review.run(self)

    # Records
    def check_records(self, segment, rtl):
        report = self.report
        reset_at = None if segment.final else segment.length

        # A stall still in force at a reset only holds records that the reset discards, so it
        # allows no drops. Records released from 200 clocks before it on are optional.
        held_from = None
        if reset_at is not None and segment.readies and segment.readies[-1][1] == 0:
            held_from = segment.readies[-1][0]
        stalled = any(percent == 0 for clock, percent in segment.readies if clock != held_from)
        cutoff = reset_at if held_from is None else min(reset_at, held_from)
        expected = segment.records
        by_key = {}
        for record in expected:
            by_key[(record["channel"], record["ts"])] = record
            required = True
            if reset_at is not None:
                if record["ts_clock"] + spec.L_REL >= reset_at:
                    required = False
                    record["forbidden"] = True
                elif record["ts_clock"] + spec.L_REL + 200 >= cutoff:
                    required = False
            if record["optional"] or record["lost_uncertain"] or record.get("class_unknown"):
                required = False
            record["required"] = required
        report.info(f"segment {segment.index}: {len(rtl)} records from the testbench, "
                    f"{len(expected)} from the model{' (output stalled: drops allowed)' if stalled else ''}")

        matched = set()
        previous = None
        compared = 0
        loose = 0
        for record in rtl:
            if record["unused0"] or record["unused1"]:
                report.error(f"{describe(record)}: unused record bits are not 0")
            for name in ("short", "tail", "total"):
                if not spec.SUM_MIN <= record[name] <= spec.SUM_MAX:
                    report.error(f"{describe(record)}: {name} {record[name]} is not a sign-extended 24-bit value")
            key = (record["channel"], record["ts"])
            model_record = by_key.get(key)
            if model_record is None or key in matched:
                report.error(f"{describe(record)} (records.txt line {record['line']}): no such record in the model")
                continue
            matched.add(key)
            if model_record.get("forbidden"):
                report.error(f"{describe(record)}: record left although its age could not reach L_REL before the reset")
            order_key = (model_record["epoch"], record["ts"], record["frac"], record["channel"])
            if previous is not None and order_key < previous:
                report.error(f"{describe(record)}: output order, key below the previous record's")
            previous = order_key
            if record["out"] < model_record["ts_clock"] + spec.L_REL + 1:
                report.error(f"{describe(record)}: second beat in clock {record['out']}, before the time-stamp "
                             f"clock {model_record['ts_clock']} + L_REL")
            if model_record.get("class_unknown"):
                loose += 1
                continue
            ignore = ("flags",) if stalled else ()
            candidates = [model_record] + model_record["alternatives"]
            best = None
            for candidate in candidates:
                wrong = compare_fields(record, candidate, ignore)
                if stalled:
                    flag_mask = ~spec.FLAG_AFTER_LOSS & 0xFFFF
                    if (record["flags"] & flag_mask) != (candidate["flags"] & flag_mask):
                        wrong.append("flags")
                if best is None or len(wrong) < len(best[0]):
                    best = (wrong, candidate)
            compared += 1
            if best[0]:
                if model_record["optional"]:
                    loose += 1
                    continue
                texts = [f"{name} {field_text(name, record[name])} expected "
                         f"{field_text(name, best[1][name])}" for name in best[0]]
                report.error(f"{describe(record)} (onset {model_record['onset']}): " + ", ".join(texts))
        # Records the testbench did not see
        missing_by_channel = {}
        for record in expected:
            key = (record["channel"], record["ts"])
            if key in matched or not record["required"]:
                continue
            if stalled:
                missing_by_channel.setdefault(record["channel"], []).append(record)
                continue
            report.error(f"{describe(record)} (onset {record['onset']}): expected record did not appear")
        if stalled:
            self.check_drops(segment, rtl, expected, matched, missing_by_channel)
        if held_from is not None:
            self.check_held_at_reset(segment, rtl, expected, matched, held_from)
        optional = sum(1 for record in expected if not record["required"])
        report.info(f"segment {segment.index}: {compared} records compared field by field, "
                    f"{optional} optional in the model (uncertain timing or before a reset), "
                    f"{loose} checked by invariants only")

    def check_held_at_reset(self, segment, rtl, expected, matched, held_from):
        """Records held by a stall at a reset: none leaves, and some were waiting.

        The lanes replay the same stimulus after a reset, so a held record that came out again
        would repeat a later record's key or leave before its age reached L_REL, which the
        record checks of the next segment report.
        """
        report = self.report
        reset_at = segment.length
        late = [record for record in rtl if record["out"] >= held_from]
        for record in late:
            report.error(f"{describe(record)}: second beat in clock {record['out']} while tready was held "
                         f"low from clock {held_from}")
        held = [record for record in expected if (record["channel"], record["ts"]) not in matched
                and not record.get("forbidden") and record["ts_clock"] + spec.L_REL < reset_at]
        report.info(f"segment {segment.index}: {len(held)} records eligible but held by the stall at the "
                    f"reset in clock {reset_at}")
        meta = {}
        if os.path.exists(self.path("case.json")):
            with open(self.path("case.json")) as handle:
                meta = json.load(handle)
        if meta.get("reset_while_waiting") and not held:
            report.error(f"segment {segment.index}: no record was waiting when the reset came")

    def check_drops(self, segment, rtl, expected, matched, missing_by_channel):
        """Drops under a stall: subsequence, AFTER_LOSS on the next record and a full queue."""
        report = self.report
        total = 0
        out_by_channel = {}
        for record in rtl:
            out_by_channel.setdefault(record["channel"], []).append(record)
        for ch, missing in missing_by_channel.items():
            total += len(missing)
            outs = out_by_channel.get(ch, [])
            for lost in missing:
                waiting = sum(1 for record in outs if record["ts"] < lost["ts"]
                              and record["out"] - 1 > lost["ts_clock"])
                if waiting < spec.RECORD_DEPTH:
                    report.error(f"{describe(lost)}: dropped although only {waiting} earlier records of the "
                                 f"channel were still waiting")
                later = [record for record in outs if record["ts"] > lost["ts"]]
                if later and not later[0]["flags"] & spec.FLAG_AFTER_LOSS:
                    report.error(f"{describe(later[0])}: first record after a dropped one lacks AFTER_LOSS")
            self.dropped.extend(missing)
        # AFTER_LOSS only where a loss happened, with the model's records and the lost times looked up by key
        by_key = {}
        for record in expected:
            by_key.setdefault((record["channel"], record["ts"]), record)
        lost_times = {}
        for record in self.dropped:
            lost_times.setdefault(record["channel"], set()).add(record["ts"])
        lost_times = {ch: sorted(times) for ch, times in lost_times.items()}
        for ch, outs in out_by_channel.items():
            times = lost_times.get(ch, [])
            previous_ts = None
            for record in outs:
                model_record = by_key.get((ch, record["ts"]))
                if model_record is None:
                    continue
                expected_flag = model_record["flags"] & spec.FLAG_AFTER_LOSS
                low = 0 if previous_ts is None else bisect.bisect_right(times, previous_ts)
                gap = low < len(times) and times[low] < record["ts"]
                if record["flags"] & spec.FLAG_AFTER_LOSS and not (expected_flag or gap):
                    report.error(f"{describe(record)}: AFTER_LOSS without a loss before it")
                previous_ts = record["ts"]
        report.info(f"segment {segment.index}: {total} records missing under the stall, "
                    f"checked against DROPPED and AFTER_LOSS")
        segment.rtl_dropped = {}
        for record in self.dropped:
            segment.rtl_dropped.setdefault(record["channel"], []).append(record["ts_clock"])
        segment.rtl_records = rtl

    # Reads
    def check_reads(self, reads):
        report = self.report
        issued = []
        for segment in self.model.segments:
            for start, op, args, line in segment.reads:
                issued.append((segment, start, op, args, line))
        if len(reads) != len(issued):
            report.error(f"apb.txt has {len(reads)} reads, cmds.txt issues {len(issued)}")
        counters = 0
        for (segment, start, op, args, line), read in zip(issued, reads):
            address = args[0]
            if read["address"] != address:
                report.error(f"apb.txt line {read['line']}: address 0x{read['address']:04x}, "
                             f"cmds.txt line {line} reads 0x{address:04x}")
                continue
            kind = block.decode(address)
            if (kind is None) != bool(read["error"]):
                report.error(f"read 0x{address:04x} (cmds.txt line {line}): pslverr {read['error']}, expected "
                             f"{int(kind is None)}")
                continue
            if kind is None:
                if read["data"]:
                    report.error(f"read 0x{address:04x}: error read returned 0x{read['data']:08x}")
                continue
            # A read returns the contents of the second access clock, the one before pready
            clock = start + READ_CLOCK
            if read["clock"] not in (start + 3, start + 4) and segment.final:
                report.note(f"read 0x{address:04x} logged in clock {read['clock']}, issued in {start}")
            expectation = self.expect(segment, kind, clock, reads, read)
            if expectation is None:
                continue
            if kind[0] == "counter":
                counters += 1
            if op == "R" and expectation.kind == "exact":
                mask = args[2] & expectation.mask
                if (args[1] & mask) != (expectation.value & mask):
                    report.error(f"cmds.txt line {line}: R 0x{address:04x} expects 0x{args[1]:08x}, the model "
                                 f"gives {expectation.describe()}")
            if not expectation.accepts(read["data"]):
                report.error(f"read 0x{address:04x} (cmds.txt line {line}, clock {clock}): 0x{read['data']:08x}, "
                             f"expected {expectation.describe()} {expectation.note}")
        report.info(f"{len(reads)} reads checked, {counters} of them counter snapshots")
        self.check_conservation(reads, issued)

    def status_word(self, segment, clock):
        bank, valid = self.model.bank_state(segment, clock)
        word = bank | (spec.STATUS_BANK_VALID if valid else 0)
        armed = False
        shown = {spec.STATUS_SYNC_MISSED: None, spec.STATUS_SYNC_LOADED: None}
        bits = {"missed": spec.STATUS_SYNC_MISSED, "loaded": spec.STATUS_SYNC_LOADED}
        events = []
        for effect in segment.sync_arms:
            events.append((effect, "arm"))
        for decision, outcome, _near in segment.sync_events:
            events.append((decision + 1, outcome))
        for effect, mask in segment.status_clears:
            events.append((effect, ("clear", mask)))
        for when, what in sorted(events, key=lambda item: item[0]):
            if when > clock:
                break
            if what == "arm":
                armed = True
            elif what in bits:
                armed = False
                shown[bits[what]] = when
            else:
                # A clear completing in or before the clock an outcome first shows leaves it set
                for bit, since in shown.items():
                    if what[1] & bit and since is not None and since < when - 1:
                        shown[bit] = None
        word |= spec.STATUS_SYNC_ARMED if armed else 0
        for bit, since in shown.items():
            word |= bit if since is not None else 0
        # Check IDLE only well inside or well away from activity
        busy = any(low + IDLE_MARGIN <= clock <= high - IDLE_MARGIN for low, high in segment.in_flight)
        near = any(low - IDLE_MARGIN <= clock <= high + IDLE_MARGIN for low, high in segment.in_flight)
        mask = ~spec.STATUS_IDLE & 0xFFFFFFFF if near and not busy else 0xFFFFFFFF
        word |= 0 if near else spec.STATUS_IDLE
        return word, mask

    def snapshot_window(self, segment, clock):
        """Clock of the snapshot a read sees and the start of its counting window."""
        taken = [item for item in segment.snapshots if item[0] < clock]
        if not taken:
            return None, None
        when = taken[-1][0]
        start = 0
        for snap_clock, clear in segment.snapshots:
            if snap_clock < when and clear:
                start = snap_clock
        return when, start

    def expect(self, segment, kind, clock, reads, read):
        model = self.model
        if kind[0] == "global":
            register = kind[1]
            if register == spec.REG_ID:
                return block.Expectation("exact", spec.ID_VALUE)
            if register == spec.REG_VERSION:
                return block.Expectation("exact", spec.VERSION_VALUE)
            if register == spec.REG_CONTROL:
                return block.Expectation("exact", block.value_at(segment.run_changes, clock))
            if register == spec.REG_ENABLE:
                return block.Expectation("exact", block.value_at(segment.enable_changes, clock))
            if register == spec.REG_APPLY:
                word = 0
                mask = 0xFFFFFFFF
                for ch, channel in enumerate(segment.models):
                    if clock < channel.length and channel.pending_flag[clock]:
                        word |= 1 << ch
                    if any(low <= clock <= high for low, high, _ in channel.uncertain):
                        mask &= ~(1 << ch)
                return block.Expectation("exact", word, mask)
            if register == spec.REG_COMMAND:
                return block.Expectation("exact", 0)
            if register == spec.REG_STATUS:
                word, mask = self.status_word(segment, clock)
                return block.Expectation("exact", word, mask, note="(IDLE masked near traffic)" if mask != 0xFFFFFFFF else "")
            if register == spec.REG_BIN_BASE:
                return block.Expectation("exact", block.value_at(segment.bin_base, clock))
            if register == spec.REG_SYNC_VALUE_LO:
                return block.Expectation("exact", block.value_at(segment.sync_values, clock) & 0xFFFFFFFF)
            if register == spec.REG_SYNC_VALUE_HI:
                return block.Expectation("exact", block.value_at(segment.sync_values, clock) >> 32)
            if register in (spec.REG_SNAP_NOW_LO, spec.REG_SNAP_NOW_HI):
                when, _start = self.snapshot_window(segment, clock)
                now = model.now(segment, when) if when is not None else 0
                value = now & 0xFFFFFFFF if register == spec.REG_SNAP_NOW_LO else now >> 32
                return block.Expectation("exact", value)
            return block.Expectation("exact", 0)
        if kind[0] == "fraction":
            table = segment.inputs[0].fraction_table_at(clock) if segment.inputs else list(range(64))
            return block.Expectation("exact", table[kind[1]])
        if kind[0] == "threshold":
            bank, _valid = model.bank_state(segment, clock)
            word = model.threshold_word(segment, bank ^ 1, kind[1], clock)
            if word is None:
                return block.Expectation("any", note="(never written since reset)")
            return block.Expectation("exact", word)
        ch = kind[1]
        channel = segment.models[ch]
        if kind[0] == "shadow":
            config = segment.inputs[ch].shadow_at(clock)
            return block.Expectation("exact", spec.pack_channel_register(kind[2], config))
        if kind[0] == "active":
            values = set()
            uncertain = any(low <= clock <= high for low, high, _ in channel.uncertain)
            for effect, config in channel.config_changes:
                if effect <= clock or (uncertain and effect <= clock + channel_model.RELEASE_SPREAD):
                    current = spec.pack_channel_register(kind[2], config)
                    if not uncertain:
                        values = {current}
                    else:
                        values.add(current)
            return block.Expectation("set", values=values)
        if kind[0] == "status":
            low = max(0, clock - block.STATUS_LAG)
            high = min(clock, channel.length - 1)
            offset = kind[2]
            values = set()
            mask = 0xFFFFFFFF
            for t in range(low, high + 1):
                if offset == spec.CH_BASELINE_STATUS:
                    values.add(channel.baseline[t])
                elif offset == spec.CH_NOISE_STATUS:
                    values.add(channel.noise[t])
                elif offset == spec.CH_STUCK:
                    values.add(channel.stuck[t])
                else:
                    word = (spec.CHANNEL_STATUS_EXCURSION if channel.excursion_flag[t] else 0)
                    word |= spec.CHANNEL_STATUS_WARMUP if channel.warmup_flag[t] else 0
                    word |= spec.CHANNEL_STATUS_SETTLED if channel.settled[t] else 0
                    idle, certain = channel_idle(channel, t)
                    word |= spec.CHANNEL_STATUS_IDLE if idle else 0
                    if not certain:
                        mask &= ~spec.CHANNEL_STATUS_IDLE
                    values.add(word)
            return block.Expectation("set", values=values, mask=mask)
        if kind[0] == "counter":
            return self.expect_counter(segment, ch, kind[2], clock, reads, read)
        return None

    def counter_times(self, segment, ch, name):
        """Possible increment clocks of a counter as (low, high) pairs."""
        channel = segment.models[ch]
        if name in ("TRIGGERS", "REJECTED", "LOST"):
            if name == "TRIGGERS":
                ends = [trigger["end"] for trigger in channel.triggers]
            elif name == "REJECTED":
                ends = [reject["end"] for reject in channel.rejects]
            else:
                ends = [trigger["end"] for trigger in channel.triggers if trigger["lost"]]
            return [(end, end + SAMPLE_COUNTER_LAG) for end in ends]
        if name in ("OVER_RANGE", "MISSING"):
            times = channel.over_range_count if name == "OVER_RANGE" else channel.missing_count
            return [(t, t + SAMPLE_COUNTER_LAG) for t in times]
        if name == "DROPPED":
            dropped = getattr(segment, "rtl_dropped", {}).get(ch, [])
            return [(t, t + spec.L_REL) for t in dropped]
        records = getattr(segment, "rtl_records_by_channel", None)
        if records is None:
            segment.rtl_records_by_channel = {}
            for record in getattr(segment, "rtl_records", []) or self.segment_rtl(segment):
                segment.rtl_records_by_channel.setdefault(record["channel"], []).append(record)
            records = segment.rtl_records_by_channel
        rows = records.get(ch, [])
        if name == "PILEUP_FLAGGED":
            chosen = [record for record in rows if record["flags"] & spec.PILEUP_FLAGS]
        else:
            code = spec.CLASS_NAMES.index(name)
            chosen = [record for record in rows if record["class"] == code]
        return [(record["out"] - OUTPUT_LAG[0], record["out"] + OUTPUT_LAG[1]) for record in chosen]

    def segment_rtl(self, segment):
        rtl_segments = files.read_records(self.path("records.txt"))
        if segment.index < len(rtl_segments):
            segment.rtl_records = rtl_segments[segment.index]
            return segment.rtl_records
        return []

    def expect_counter(self, segment, ch, offset, clock, reads, read):
        when, start = self.snapshot_window(segment, clock)
        if when is None:
            return block.Expectation("exact", 0)
        name = next(key for key, value in spec.COUNTER_OFFSETS.items() if value == offset)
        last = when - 1
        if name.startswith(("LIVE", "DEAD")):
            channel = segment.models[ch]
            series = np.cumsum(channel.live if name.startswith("LIVE") else channel.dead)
            values = set()
            arms = sum(1 for trigger in channel.triggers if start <= trigger["onset"] <= last)
            arms += sum(1 for reject in channel.rejects if start <= reject["onset"] <= last)
            for lag in range(0, block.STATUS_LAG + 1):
                high = min(last - lag, len(series) - 1)
                low = start - lag - 1
                total = (series[high] if high >= 0 else 0) - (series[low] if low >= 0 else 0)
                values.add(int(total))
            tolerance = arms + sum(2 * channel_model.RELEASE_SPREAD for low, high, _ in channel.uncertain
                                   if low <= last and high >= start)
            value_low = min(values) - tolerance
            value_high = max(values) + tolerance
            if name.endswith("_LO"):
                if value_high - value_low < (1 << 32) and (value_low >> 32) == (value_high >> 32):
                    return block.Expectation("range", low=value_low & 0xFFFFFFFF, high=value_high & 0xFFFFFFFF,
                                             note=f"({name}, snapshot at clock {when})")
                return None
            return block.Expectation("range", low=value_low >> 32, high=value_high >> 32, note=f"({name})")
        times = self.counter_times(segment, ch, name)
        sure = sum(1 for low, high in times if low >= start and high <= last)
        maybe = sum(1 for low, high in times if high >= start and low <= last)
        return block.Expectation("range", low=sure, high=maybe,
                                 note=f"({name} channel {ch}, snapshot at clock {when}, counting from {start})")

    def check_conservation(self, reads, issued):
        """TRIGGERS = classes + LOST + DROPPED, summed over snapshots, once idle."""
        report = self.report
        for segment in self.model.segments:
            sums = {}
            last_snapshot = {}
            for (seg, start, op, args, line), read in zip(issued, reads):
                if seg is not segment or read["error"]:
                    continue
                kind = block.decode(args[0])
                if not kind or kind[0] != "counter":
                    continue
                ch = kind[1]
                name = next(key for key, value in spec.COUNTER_OFFSETS.items() if value == kind[2])
                when, _start = self.snapshot_window(segment, start + READ_CLOCK)
                if when is None:
                    continue
                key = (ch, name, when)
                last_snapshot[ch] = max(last_snapshot.get(ch, when), when)
                sums.setdefault(ch, {}).setdefault(when, {})[name] = read["data"]
            for ch, by_snapshot in sums.items():
                clears = [snap for snap, clear in segment.snapshots if clear]
                chosen = [when for when in by_snapshot if when in clears or when == last_snapshot[ch]]
                totals = {}
                for when in chosen:
                    for name, value in by_snapshot[when].items():
                        totals[name] = totals.get(name, 0) + value
                needed = ("TRIGGERS", "GAMMA", "NEUTRON", "AMBIGUOUS", "INVALID", "LOST", "DROPPED")
                if not all(name in totals for name in needed):
                    continue
                left = totals["TRIGGERS"]
                right = sum(totals[name] for name in needed[1:])
                if left != right:
                    report.error(f"segment {segment.index} channel {ch}: conservation TRIGGERS {left} != "
                                 f"classes + LOST + DROPPED {right}")
                else:
                    report.info(f"segment {segment.index} channel {ch}: conservation holds over "
                                f"{len(chosen)} snapshots ({left} triggers)")


def channel_idle(channel, clock):
    """Channel idle in a clock by the model, and whether that is certain."""
    idle = True
    certain = True
    margin = channel_model.RELEASE_SPREAD + block.STATUS_LAG

    # Whether a running channel reads idle is left open, so its IDLE bit is not checked
    inputs = channel.inputs
    for t in range(max(0, clock - margin), min(clock + 1, len(inputs.run))):
        if inputs.run[t] and inputs.enable[t]:
            certain = False
            break
    for trigger in channel.triggers:
        high = trigger["end"] + spec.L_DEC if trigger["lost"] else trigger["release"]
        if trigger["onset"] <= clock <= high:
            idle = False
        if trigger["onset"] - margin <= clock <= high + margin:
            certain = False
    for reject in channel.rejects:
        if reject["onset"] <= clock <= reject["end"]:
            idle = False
        if reject["onset"] - margin <= clock <= reject["end"] + margin:
            certain = False
    return idle, certain


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check records.txt and apb.txt of a case against the model")
    parser.add_argument("casedir")
    args = parser.parse_args(argv)
    report = Report()
    try:
        Checker(args.casedir, report).run()
    except (OSError, ValueError) as problem:
        report.error(f"could not check {args.casedir}: {problem}")
    if report.errors:
        print(f"FAIL check {args.casedir}: {report.errors} mismatches", flush=True)
        return 1
    print(f"PASS check {args.casedir}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
