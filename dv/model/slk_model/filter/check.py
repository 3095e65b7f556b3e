"""Compare a filter run with the model: python -m slk_model.filter.check <run folder>."""

import argparse
import os
import sys

from .. import files as top_files
from . import files
from . import spec
from .model import FilterModel

CHECKS = ("waits", "errors", "reads", "outputs", "latency", "irq", "input_ready", "conservation")
PRINTED = 200


class Report:
    def __init__(self, limit=PRINTED):
        """Print at most limit mismatches; None prints none."""
        self.errors = 0
        self.limit = limit

    def mismatch(self, text):
        self.errors += 1
        if self.limit is None:
            return
        if self.errors <= self.limit:
            print(f"check: MISMATCH {text}", flush=True)
        elif self.errors == self.limit + 1:
            print("check: further mismatches not printed", flush=True)

    def info(self, text):
        if self.limit is not None:
            print(f"check: {text}", flush=True)


def command_plan(path):
    """Per reset segment: the clock of the RESET, ABORT or END that closes it, whether it is an ABORT, the planned
    accesses as (op, address, line) and the READY changes as (clock, percent)."""
    segments = [{"accesses": [], "readies": []}]
    for clock, op, args, line in top_files.read_commands(path):
        if op in ("RESET", "ABORT", "END"):
            segments[-1].update(end=clock, aborted=op == "ABORT", closing=op)
            segments.append({"accesses": [], "readies": []})
        elif op in ("W", "WE", "R", "RE", "RL"):
            segments[-1]["accesses"].append((op, args[0], line))
        elif op == "READY":
            segments[-1]["readies"].append((clock, args[0]))
    closed = [segment for segment in segments if "end" in segment]
    return closed, any(segment["closing"] == "END" for segment in closed)


def describe(access):
    kind = "W" if access.write else "R"
    text = (f"line {access.line}: {kind} 0x{access.address:04x} ({spec.register_name(access.address)}) ready at "
            f"clock {access.ready}")
    if access.write:
        text += f" data 0x{access.data:08x} pstrb 0x{access.strobe:x}"
    return text


def is_abandoned(access):
    return getattr(access, "abandoned", False)


def levels(changes, end, column):
    """Per-clock values of one column of a change log, 0 before its first line."""
    values = [0] * end
    points = [(clock, fields[column]) for clock, *fields in changes]
    for index, (clock, value) in enumerate(points):
        stop = points[index + 1][0] if index + 1 < len(points) else end
        for position in range(max(clock, 0), min(stop, end)):
            values[position] = value
    return values


class SegmentCheck:
    def __init__(self, report, number, logs, plan, end, planned_beats, checks, channel_count_bits):
        self.report = report
        self.number = number
        self.in_beats, self.out_beats, accesses, self.irq, self.ready = logs
        self.accesses = [access for access in accesses if not is_abandoned(access)]
        self.plan = plan
        self.end = end
        self.planned_beats = planned_beats
        self.checks = checks
        self.channel_count_bits = channel_count_bits
        self.counts = {"reads": 0, "writes": 0, "outputs": 0, "latency": 0, "irq": 0, "conservation": 0}

    def mismatch(self, text):
        self.report.mismatch(f"segment {self.number}: {text}")

    def info(self, text):
        self.report.info(f"segment {self.number}: {text}")

    def run(self):
        for name, beats in (("input", self.in_beats), ("output", self.out_beats)):
            for previous, beat in zip(beats, beats[1:]):
                if beat[0] <= previous[0]:
                    self.mismatch(f"{name} beat clock {beat[0]} follows clock {previous[0]} in the log")
                    return None
        late = [beat for beat in self.in_beats + self.out_beats if beat[0] >= self.end]
        if late:
            self.mismatch(f"a beat is logged in clock {late[0][0]}, at or after the segment's end in clock {self.end}")
            return None
        self.check_source()
        self.model = FilterModel(self.channel_count_bits).run(self.in_beats, self.out_beats, self.accesses, self.end)
        if "waits" in self.checks:
            self.check_waits()
        self.check_accesses()
        if "outputs" in self.checks:
            self.check_outputs()
        if "latency" in self.checks:
            self.check_latency()
        if "irq" in self.checks:
            self.check_irq()
        if "input_ready" in self.checks:
            self.check_input_ready()
        if "conservation" in self.checks:
            self.check_conservation()
        return self.model

    def check_source(self):
        """The transferred beats are the planned ones in order, none before its planned clock."""
        for index, (clock, last, data) in enumerate(self.in_beats):
            if index >= len(self.planned_beats):
                self.mismatch(f"input beat in clock {clock} is beyond the {len(self.planned_beats)} of beats.txt")
                return
            planned, planned_last, planned_data = self.planned_beats[index]
            if (last, data) != (planned_last, planned_data) or clock < planned:
                self.mismatch(f"input beat {index} in clock {clock} is not beat {index} of beats.txt (planned "
                              f"from clock {planned})")
                return
        if self.plan["closing"] == "END" and len(self.in_beats) != len(self.planned_beats):
            self.mismatch(f"{len(self.planned_beats) - len(self.in_beats)} beats of beats.txt were never "
                          f"transferred")

    def check_waits(self):
        for access in self.accesses:
            clocks = access.ready - access.setup + 1
            if clocks != spec.access_clocks(access.address):
                self.mismatch(f"{describe(access)}: {clocks - 2} wait states, expected {spec.WAIT_STATES}")

    def check_accesses(self):
        for access in self.accesses:
            if "errors" in self.checks and bool(access.error) != bool(access.expect_error):
                reason = f" ({access.refusal})" if access.refusal else ""
                self.mismatch(f"{describe(access)}: pslverr {int(bool(access.error))}, expected "
                              f"{int(bool(access.expect_error))}{reason}")
            if access.write:
                self.counts["writes"] += 1
                continue
            self.counts["reads"] += 1
            if "reads" in self.checks and access.data != access.expect:
                self.mismatch(f"{describe(access)}: read 0x{access.data:08x}, expected 0x{access.expect:08x}")

    def check_outputs(self):
        model = self.model
        for problem in model.output_problems:
            self.mismatch(problem)
        expected = model.expected
        seen = model.out_records
        shown = 0
        for index, (record, (first_clock, second_clock, first, second)) in enumerate(zip(expected, seen)):
            self.counts["outputs"] += 1
            if (first, second) == (record.out_first, record.second):
                continue
            shown += 1
            if shown > 20:
                continue
            self.mismatch(f"output record {index} (beats in clocks {first_clock} and {second_clock}) is "
                          f"{first:032x} {second:032x}, expected {record.describe()} leaving as "
                          f"{record.out_first:032x} {record.second:032x}{self.verdict(record, first)}")
        if len(seen) > len(expected):
            self.mismatch(f"{len(seen) - len(expected)} output records beyond the {len(expected)} expected, the "
                          f"first in clock {seen[len(expected)][0]}")
        missing = expected[len(seen):]
        if missing and self.plan["closing"] == "END":
            self.mismatch(f"{len(missing)} expected records never left, the first {missing[0].describe()}")
        elif missing:
            self.info(f"{len(missing)} records inside the filter when the reset fell, discarded by it")
        if model.out_partial is not None and self.plan["closing"] == "END":
            self.mismatch(f"a first output beat in clock {model.out_partial[0]} has no second beat")

    @staticmethod
    def verdict(record, first):
        flags = first >> spec.FLAGS_LSB & (spec.FLAG_CROSSTALK | spec.FLAG_VETOED)
        want = record.out_first >> spec.FLAGS_LSB & (spec.FLAG_CROSSTALK | spec.FLAG_VETOED)
        if first & ~(0x3 << (spec.FLAGS_LSB + 11)) == record.out_first & ~(0x3 << (spec.FLAGS_LSB + 11)):
            return (f" (only the filter's flags differ: seen CROSSTALK {flags >> 11 & 1} VETOED {flags >> 12 & 1}, "
                    f"expected {want >> 11 & 1} {want >> 12 & 1})")
        return ""

    def check_latency(self):
        """First beat L_FILTER clocks after arrival when the FIFO is empty, never earlier."""
        output_ready = levels(self.ready, self.end, 1)
        previous_out = None
        for record in self.model.expected:
            if not record.out_clocks:
                break
            first_clock, second_clock = record.out_clocks
            valid = record.arrival + spec.L_FILTER
            self.counts["latency"] += 1
            if first_clock < valid:
                self.mismatch(f"{record.describe()} left with its first beat in clock {first_clock}, before "
                              f"arrival + L_FILTER = {valid}")
            elif previous_out is None or previous_out < valid:
                wanted = next((clock for clock in range(valid, self.end) if output_ready[clock]), None)
                if wanted is not None and first_clock != wanted:
                    self.mismatch(f"{record.describe()} left with its first beat in clock {first_clock}; with the "
                                  f"FIFO empty it is valid from clock {valid}, and m_axis_tready was first high "
                                  f"in clock {wanted}")
                elif first_clock == valid and valid + 1 < self.end and output_ready[valid + 1] \
                        and second_clock != valid + 1:
                    self.mismatch(f"{record.describe()} left with its second beat in clock {second_clock}, "
                                  f"expected {valid + 1}")
            previous_out = second_clock

    def check_irq(self):
        observed = []
        level = 0
        for clock, value in self.irq:
            if value != level:
                observed.append((clock, value))
                level = value
        expected = self.model.irq_changes()
        self.counts["irq"] = len(expected)
        if observed == expected:
            return
        first = next((index for index, pair in enumerate(zip(observed, expected)) if pair[0] != pair[1]),
                     min(len(observed), len(expected)))
        seen = observed[first] if first < len(observed) else "none"
        wanted = expected[first] if first < len(expected) else "none"
        self.mismatch(f"irq change {first + 1} was {seen}, expected {wanted} ({len(observed)} changes seen, "
                      f"{len(expected)} expected)")

    def check_input_ready(self):
        if not self.ready:
            self.mismatch("the ready log has no line")
            return
        observed = levels(self.ready, self.end, 0)
        expected = self.model.input_ready()
        wrong = [clock for clock in range(self.end) if observed[clock] != expected[clock]]
        for clock in wrong[:10]:
            self.mismatch(f"s_axis_tready {observed[clock]} in clock {clock}, expected {expected[clock]} (FIFO and "
                          f"accepted records at the end of clock {clock - 1})")
        if len(wrong) > 10:
            self.mismatch(f"s_axis_tready differs in {len(wrong)} clocks in all")
        for clock, _last, _data in self.in_beats:
            if not observed[clock]:
                self.mismatch(f"input beat transferred in clock {clock} while the ready log shows tready low")
                break
        self.low_clocks = sum(1 for value in observed if not value)

    def check_conservation(self):
        """RECORDS_IN = RECORDS_OUT + DROPPED + records inside, on the model's totals; and exactly, with nothing
        inside, on the last counter reads after the stream went quiet."""
        model = self.model
        totals = model.totals()
        inside = model.inside_arrived()
        self.counts["conservation"] += 1
        if totals["RECORDS_IN"] != totals["RECORDS_OUT"] + totals["DROPPED"] + inside:
            self.mismatch(f"model totals: RECORDS_IN {totals['RECORDS_IN']} is not RECORDS_OUT "
                          f"{totals['RECORDS_OUT']} + DROPPED {totals['DROPPED']} + {inside} inside")
        if self.plan["closing"] != "END":
            return
        quiet = max([beat[0] for beat in self.in_beats + self.out_beats] + [0]) + spec.L_COUNT + 1
        values = {}
        for access in self.accesses:
            if not access.write and not access.error and access.ready > quiet:
                values.setdefault(access.address, []).append(access)
        read = {}
        for name in ("RECORDS_IN", "RECORDS_OUT", "DROPPED"):
            lows = values.get(spec.COUNTER_OFFSET[name], [])
            highs = values.get(spec.COUNTER_OFFSET[name] + 4, [])
            pairs = [(low, high) for low in lows for high in highs if high.ready > low.ready]
            if pairs:
                low, high = pairs[-1]
                read[name] = high.data << 32 | low.data
        if len(read) < 3:
            self.mismatch("RECORDS_IN, RECORDS_OUT and DROPPED were not all read after the last beat, so "
                          "conservation could not be checked on the registers")
            return
        self.counts["conservation"] += 1
        if read["RECORDS_IN"] != read["RECORDS_OUT"] + read["DROPPED"]:
            self.mismatch(f"last reads: RECORDS_IN {read['RECORDS_IN']} is not RECORDS_OUT {read['RECORDS_OUT']} "
                          f"+ DROPPED {read['DROPPED']}")
        else:
            self.info(f"conservation on the last reads: RECORDS_IN {read['RECORDS_IN']} = RECORDS_OUT "
                      f"{read['RECORDS_OUT']} + DROPPED {read['DROPPED']}")


def check_completed(report, number, planned, accesses, abort_clock=None):
    """Every planned access has a line in the log, in order, and an ABORT abandons the access it cuts."""
    for index, (op, address, line) in enumerate(planned):
        if index >= len(accesses):
            report.mismatch(f"segment {number}: {len(planned) - index} accesses of the command file, from line "
                            f"{line}, have no line in {files.APB_LOG} (the run ended early)")
            return
        access = accesses[index]
        if access.write != op.startswith("W") or access.address != address:
            report.mismatch(f"segment {number}: {files.APB_LOG} line {access.line} is "
                            f"{'W' if access.write else 'R'} 0x{access.address:04x}, but command line {line} is "
                            f"{op} 0x{address:04x}")
            return
        access.line = line
        last = access.setup + spec.access_clocks(address) - 1
        cut = abort_clock is not None and access.setup <= abort_clock <= last
        if cut != is_abandoned(access):
            report.mismatch(f"segment {number}: the access of command line {line} is "
                            f"{'abandoned' if is_abandoned(access) else 'completed'} in {files.APB_LOG}, expected "
                            f"{'abandoned' if cut else 'completed'}")
    if len(accesses) > len(planned):
        report.mismatch(f"segment {number}: {files.APB_LOG} has {len(accesses) - len(planned)} accesses beyond "
                        f"the command file's")


def cover_counts(models):
    """Events of the test plan's cover list that the model saw in the run."""
    counts = {name: 0 for name in ("crosstalk_end", "crosstalk_beyond", "veto_end", "veto_beyond", "both_rules",
                                   "order_error", "frame_early", "frame_missing", "enable_in_judge",
                                   "channel_saturated")}
    pairs = {}
    for model in models:
        if model is None:
            continue
        for record in model.records:
            for edge in record.edges:
                counts[edge] += 1
            if record.crosstalk and record.vetoed:
                counts["both_rules"] += 1
                pair = "/".join(spec.ACTION_NAMES[action] for action in record.actions)
                pairs[pair] = pairs.get(pair, 0) + 1
            counts["order_error"] += record.order_error
        for _clock, kind in model.frame_errors:
            counts["frame_" + kind] += 1
        arrivals = [record.arrival for record in model.records]
        for clock in model.sequence.ctrl.clocks[1:]:
            # ENABLE changed from clock; a record arriving in clock - 4 to clock - 1 is in the judge
            if model.sequence.ctrl.at(clock) & spec.CTRL_ENABLE != model.sequence.ctrl.at(clock - 1) & spec.CTRL_ENABLE:
                counts["enable_in_judge"] += sum(1 for arrival in arrivals if clock - spec.L_JUDGE <= arrival < clock)
        for base in model.channel_counts:
            for events in model.channel_counts[base]:
                counts["channel_saturated"] += len(events.clocks) > model.channel_max
    return counts, pairs


def check_folder(folder, report=None):
    report = report or Report()
    names = ("cmds.txt", "beats.txt", "case.json", files.BEATS_LOG, files.OUT_LOG, files.APB_LOG, files.IRQ_LOG,
             files.READY_LOG)
    missing = [name for name in names if not os.path.exists(os.path.join(folder, name))]
    if missing:
        for name in missing:
            report.mismatch(f"{name} is missing in {folder}")
        return report, []
    meta = files.read_case_json(folder) or {}
    skipped = [name for name in meta.get("skip_checks", []) if name in CHECKS]
    unknown = [name for name in meta.get("skip_checks", []) if name not in CHECKS]
    if unknown:
        report.mismatch(f"case.json names unknown checks {unknown}")
    checks = [name for name in CHECKS if name not in skipped]
    channel_count_bits = meta.get("channel_count_bits", spec.CHANNEL_COUNT_BITS)
    plan, has_end = command_plan(os.path.join(folder, "cmds.txt"))
    if not has_end:
        report.mismatch("cmds.txt has no END")
    planned_beats = files.read_beats(os.path.join(folder, "beats.txt"))
    logs = {
        files.BEATS_LOG: files.read_beats(os.path.join(folder, files.BEATS_LOG)),
        files.OUT_LOG: files.read_beats(os.path.join(folder, files.OUT_LOG)),
        files.APB_LOG: files.read_accesses(os.path.join(folder, files.APB_LOG)),
        files.IRQ_LOG: files.read_irq(os.path.join(folder, files.IRQ_LOG)),
        files.READY_LOG: files.read_ready(os.path.join(folder, files.READY_LOG)),
    }
    segments = len(plan)
    report.info(f"case {meta.get('name')} seed {meta.get('seed')}: {segments} reset segments, checks "
                f"{', '.join(checks)}" + (f", not compared as case.json asks: {', '.join(skipped)}" if skipped else ""))
    for name, logged in logs.items():
        if len(logged) != segments:
            report.mismatch(f"{name} has {len(logged)} reset segments, cmds.txt has {segments}")
            return report, []
    if len(planned_beats) > segments:
        report.mismatch(f"beats.txt has {len(planned_beats)} reset segments, cmds.txt has {segments}")
        return report, []
    planned_beats += [[] for _ in range(segments - len(planned_beats))]
    models = []
    for number, segment_plan in enumerate(plan):
        accesses = logs[files.APB_LOG][number]
        check_completed(report, number, segment_plan["accesses"], accesses,
                        segment_plan["end"] if segment_plan["aborted"] else None)
        end = segment_plan["end"]
        ready = logs[files.READY_LOG][number]
        if segment_plan["closing"] == "END":
            if not ready:
                report.mismatch(f"segment {number}: the ready log has no closing line")
                models.append(None)
                continue
            end = ready[-1][0] + 1
        segment = SegmentCheck(report, number, (logs[files.BEATS_LOG][number], logs[files.OUT_LOG][number], accesses,
                                                logs[files.IRQ_LOG][number], ready),
                               segment_plan, end, planned_beats[number], checks, channel_count_bits)
        model = segment.run()
        models.append(model)
        if model is None:
            continue
        counts = segment.counts
        totals = model.totals()
        enabled = sum(1 for record in model.records if record.enable)
        report.info(f"segment {number}: clocks 0 to {end - 1}, {len(model.records)} records ({enabled} enabled), "
                    f"{totals['DROPPED']} dropped, {totals['CROSSTALK']} cross-talk, {totals['VETOED']} vetoed, "
                    f"{totals['ORDER_ERRORS']} order errors, {totals['FRAME_ERRORS']} framing errors")
        report.info(f"segment {number}: {counts['outputs']} output records, {counts['latency']} latencies, "
                    f"{counts['reads']} reads and {counts['writes']} writes compared, {counts['irq']} irq changes, "
                    f"s_axis_tready low in {getattr(segment, 'low_clocks', 0)} clocks, {counts['conservation']} "
                    f"conservation checks")
    covers, pairs = cover_counts(models)
    report.info("cover: " + ", ".join(f"{name} {count}" for name, count in covers.items()))
    if pairs:
        report.info("cover: both rules held with actions " + ", ".join(f"{pair} {count}"
                                                                       for pair, count in sorted(pairs.items())))
    return report, models


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a filter run against the model.")
    parser.add_argument("folder")
    args = parser.parse_args(argv)
    try:
        report, _models = check_folder(args.folder)
    except (OSError, ValueError, KeyError, TypeError, IndexError) as error:
        print(f"check: ERROR {error}", flush=True)
        print("FAIL filter check: a file could not be read or the model stopped", flush=True)
        return 1
    if report.errors:
        print(f"FAIL filter check: {report.errors} mismatches", flush=True)
        return 1
    print("PASS filter check", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
