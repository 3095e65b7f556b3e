"""Compare a gain engine run with the model: python -m slk_model.gain.check <run folder>."""

import argparse
import os
import sys

from .. import files as top_files
from . import files
from . import spec
from .model import GainModel

CHECKS = ("waits", "errors", "reads", "strobes", "irq", "conservation")


class Report:
    def __init__(self, limit=200):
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
    """Clock of every RESET, ABORT and END, the APB accesses of each segment, and whether each segment ends
    in an ABORT, from the command file."""
    ends = []
    aborted = []
    planned = [[]]
    has_end = False
    for clock, op, args, line in top_files.read_commands(path):
        if op in ("RESET", "ABORT", "END"):
            ends.append(clock)
            aborted.append(op == "ABORT")
            planned.append([])
            has_end = has_end or op == "END"
        elif op in ("W", "WE", "R", "RE", "RL"):
            planned[-1].append((op, args[0], line))
    return ends, planned[:len(ends)], has_end, aborted


def describe(access):
    kind = "W" if access.write else "R"
    return (f"line {access.line}: {kind} 0x{access.address:04x} ({spec.register_name(access.address)}) "
            f"ready at clock {access.ready}")


def is_abandoned(access):
    return getattr(access, "abandoned", False)


def changes_of(levels):
    """Changes of a logged level, starting from 0."""
    changes = []
    level = 0
    for clock, value in levels:
        if value != level:
            changes.append((clock, value))
            level = value
    return changes


def codes_text(codes):
    return files.format_codes(codes)


class SegmentCheck:
    def __init__(self, report, number, logs, end_clock, checks):
        self.report = report
        self.number = number
        self.beats, accesses, self.irq, self.strobes = logs
        self.accesses = [access for access in accesses if not is_abandoned(access)]
        self.end_clock = end_clock
        self.checks = checks
        self.counts = {"reads": 0, "writes": 0, "strobes": 0, "irq": 0, "conservation": 0}

    def mismatch(self, text):
        self.report.mismatch(f"segment {self.number}: {text}")

    def run(self):
        for previous, beat in zip(self.beats, self.beats[1:]):
            if beat[0] <= previous[0]:
                self.mismatch(f"beats_log.txt has beat clock {beat[0]} after {previous[0]}")
                return None
        self.model = GainModel().run(self.beats, self.accesses, self.end_clock - 1)
        if "waits" in self.checks:
            self.check_waits()
        self.check_accesses()
        if "strobes" in self.checks:
            self.check_strobes()
        if "irq" in self.checks:
            self.check_irq()
        if "conservation" in self.checks:
            self.check_conservation()
        return self.model

    def check_waits(self):
        for access in self.accesses:
            clocks = access.ready - access.setup + 1
            if clocks != spec.access_clocks(access.address):
                self.mismatch(f"{describe(access)}: {clocks - 2} wait states, expected {spec.WAIT_STATES}")

    def check_accesses(self):
        for access in self.accesses:
            if "errors" in self.checks and bool(access.error) != bool(access.expect_error):
                self.mismatch(f"{describe(access)}: pslverr {int(bool(access.error))}, expected "
                              f"{int(bool(access.expect_error))}")
            if access.write:
                self.counts["writes"] += 1
                continue
            self.counts["reads"] += 1
            if "reads" in self.checks and access.data != access.expect:
                self.mismatch(f"{describe(access)}: read 0x{access.data:08x}, expected 0x{access.expect:08x}")

    def check_strobes(self):
        expected = {clock: (mask, codes) for clock, mask, codes in self.model.strobes if clock < self.end_clock}
        seen = {}
        for clock, mask, codes in self.strobes:
            if clock in seen:
                self.mismatch(f"codes_log.txt has clock {clock} twice")
            seen[clock] = (mask, codes)
        beyond = [clock for clock in seen if clock >= self.end_clock]
        if beyond:
            self.report.info(f"segment {self.number}: {len(beyond)} strobe lines at or after clock "
                             f"{self.end_clock}, where the segment ends, not compared")
        for clock in sorted(set(expected) | set(seen)):
            if clock >= self.end_clock:
                continue
            self.counts["strobes"] += 1
            want = expected.get(clock)
            got = seen.get(clock)
            if want == got:
                continue
            if want is None:
                self.mismatch(f"strobe at clock {clock} mask {got[0]:04x} codes {codes_text(got[1])}, "
                              f"expected none")
            elif got is None:
                self.mismatch(f"no strobe at clock {clock}, expected mask {want[0]:04x} codes "
                              f"{codes_text(want[1])}")
            else:
                channels = [index for index in range(spec.CHANNELS) if want[1][index] != got[1][index]]
                self.mismatch(f"strobe at clock {clock}: mask {got[0]:04x} codes {codes_text(got[1])}, expected "
                              f"mask {want[0]:04x} codes {codes_text(want[1])} (codes differ in channels "
                              f"{channels})")

    def check_irq(self):
        observed = [change for change in changes_of(self.irq) if change[0] < self.end_clock]
        expected = [change for change in self.model.irq_changes[1:] if change[0] < self.end_clock]
        self.counts["irq"] = len(expected)
        if observed == expected:
            return
        first = next((index for index, pair in enumerate(zip(observed, expected)) if pair[0] != pair[1]),
                     min(len(observed), len(expected)))
        seen = observed[first] if first < len(observed) else "none"
        wanted = expected[first] if first < len(expected) else "none"
        self.mismatch(f"irq change {first + 1} was {seen}, expected {wanted} ({len(observed)} changes seen, "
                      f"{len(expected)} expected)")

    def check_conservation(self):
        """The Counters rules on the model's totals, and on the last reads when they follow every event."""
        model = self.model
        totals = model.counters()
        self.rules("model totals", totals, model.under_way())
        if totals["WINDOWED"] != model.batched + model.discarded + model.under_way():
            self.mismatch(f"model totals: WINDOWED {totals['WINDOWED']} is not the {model.batched} records of "
                          f"finished batches + {model.discarded} discarded + {model.under_way()} under way")
        quiet = max([beat[0] for beat in self.beats] + [access.ready for access in self.accesses if access.write]
                    + [0]) + spec.L_COUNT + 1
        values = {}
        for access in self.accesses:
            if not access.write and not access.error and access.ready > quiet:
                values[access.address] = access
        read = {}
        for name in spec.COUNTERS:
            low = values.get(spec.COUNTER_OFFSET[name])
            high = values.get(spec.COUNTER_OFFSET[name] + 4)
            if low is not None and high is not None and high.ready > low.ready:
                read[name] = high.data << 32 | low.data
        under_way = 0
        for channel in range(spec.CHANNELS):
            access = values.get(spec.channel_address(channel, spec.COUNT))
            if access is None:
                under_way = None
                break
            under_way += (access.data & 0xFFFF) + (access.data >> 16)
        first_read = min([access.ready for access in values.values()] + [1 << 62])
        if model.discard_clock + spec.L_COUNT >= first_read:
            self.report.info(f"segment {self.number}: counts were discarded after the last reads began, so "
                             f"conservation was checked on the model's totals only")
        elif all(name in read for name in ("SELECTED", "SETTLE_SKIPS", "OUT_OF_WINDOW", "WINDOWED", "BATCHES")):
            self.rules("last reads", read, under_way)
        else:
            self.report.info(f"segment {self.number}: the counters were not all read after the last event, so "
                             f"conservation was checked on the model's totals only")

    def rules(self, source, values, under_way):
        model = self.model
        self.counts["conservation"] += 1
        parts = values["SETTLE_SKIPS"] + values["OUT_OF_WINDOW"] + values["WINDOWED"]
        if values["SELECTED"] != parts:
            self.mismatch(f"{source}: SELECTED {values['SELECTED']} is not SETTLE_SKIPS + OUT_OF_WINDOW + "
                          f"WINDOWED = {parts}")
        if "RECORDS" in values and values["RECORDS"] < values["SELECTED"]:
            self.mismatch(f"{source}: RECORDS {values['RECORDS']} is below SELECTED {values['SELECTED']}")
        if model.batch_log2_changed:
            self.report.info(f"segment {self.number}: BATCH_LOG2 changed after the first windowed record, so "
                             f"WINDOWED was not checked against BATCHES on the {source}")
            return
        if under_way is None:
            under_way = model.under_way()
            where = "the model's counts under way"
        else:
            where = "the COUNT words read"
        batch = 1 << model.settings["BATCH_LOG2"]
        wanted = batch * values["BATCHES"] + model.discarded + under_way
        if values["WINDOWED"] != wanted:
            self.mismatch(f"{source}: WINDOWED {values['WINDOWED']} is not {batch} x BATCHES {values['BATCHES']} + "
                          f"{model.discarded} discarded + {under_way} under way (from {where}) = {wanted}")


def check_completed(report, number, planned, accesses, abort_clock=None):
    """Every planned access has a line in the log, in order, and the log has no other.

    With abort_clock, the segment ends in an ABORT, and an access whose setup to pready clocks hold
    that clock must be logged as abandoned in it. Every other access must have completed.
    """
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
        last = access.setup + spec.access_clocks(address) - 1
        cut = abort_clock is not None and access.setup <= abort_clock <= last
        if cut and not is_abandoned(access):
            report.mismatch(f"segment {number}: {files.APB_LOG} line {access.line} completes the access of "
                            f"command line {line}, which the ABORT in clock {abort_clock} should have abandoned")
        elif is_abandoned(access) and not cut:
            report.mismatch(f"segment {number}: {files.APB_LOG} line {access.line} shows the access of command "
                            f"line {line} abandoned in clock {access.ready}, where no reset fell in its clocks "
                            f"{access.setup} to {last}")
        elif cut and access.ready != abort_clock:
            report.mismatch(f"segment {number}: {files.APB_LOG} line {access.line} shows the access of command "
                            f"line {line} abandoned in clock {access.ready}, but the ABORT is in clock "
                            f"{abort_clock}")
        elif cut:
            report.info(f"segment {number}: the access of command line {line}, set up in clock {access.setup}, "
                        f"was abandoned by the reset in clock {abort_clock}")
    if len(accesses) > len(planned):
        report.mismatch(f"segment {number}: {files.APB_LOG} has {len(accesses) - len(planned)} accesses beyond "
                        f"the command file's")


def check_folder(folder, report=None):
    report = report or Report()
    names = ("cmds.txt", "case.json", files.BEATS_LOG, files.APB_LOG, files.IRQ_LOG, files.CODES_LOG)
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
    ends, planned, has_end, aborted = command_plan(os.path.join(folder, "cmds.txt"))
    if not has_end:
        report.mismatch("cmds.txt has no END")
    logs = {
        files.BEATS_LOG: files.read_beats(os.path.join(folder, files.BEATS_LOG)),
        files.APB_LOG: files.read_accesses(os.path.join(folder, files.APB_LOG)),
        files.IRQ_LOG: files.read_irq(os.path.join(folder, files.IRQ_LOG)),
        files.CODES_LOG: files.read_codes(os.path.join(folder, files.CODES_LOG)),
    }
    segments = len(ends)
    report.info(f"case {meta.get('name')} seed {meta.get('seed')}: {segments} reset segments, checks "
                f"{', '.join(checks)}" + (f", not compared as case.json asks: {', '.join(skipped)}" if skipped else ""))
    for name, logged in logs.items():
        if len(logged) != segments:
            report.mismatch(f"{name} has {len(logged)} reset segments, cmds.txt has {segments}")
            return report, []
    models = []
    for number in range(segments):
        accesses = logs[files.APB_LOG][number]
        check_completed(report, number, planned[number], accesses, ends[number] if aborted[number] else None)
        segment = SegmentCheck(report, number, (logs[files.BEATS_LOG][number], accesses,
                                                logs[files.IRQ_LOG][number], logs[files.CODES_LOG][number]),
                               ends[number], checks)
        model = segment.run()
        models.append(model)
        if model is None:
            continue
        counts = segment.counts
        totals = model.counters()
        report.info(f"segment {number}: clocks 0 to {ends[number] - 1}, {len(segment.beats)} beats, "
                    f"{totals['RECORDS']} records while enabled, {totals['WINDOWED']} windowed, "
                    f"{totals['BATCHES']} batches, {totals['UPDATES']} updates, {totals['FRAME_ERRORS']} framing errors")
        report.info(f"segment {number}: {counts['reads']} reads and {counts['writes']} writes compared, "
                    f"{counts['strobes']} strobe clocks, {counts['irq']} irq changes, {counts['conservation']} "
                    f"conservation checks")
    return report, models


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check a gain engine run against the model.")
    parser.add_argument("folder")
    args = parser.parse_args(argv)
    try:
        report, _models = check_folder(args.folder)
    except (OSError, ValueError, KeyError, TypeError) as error:
        print(f"check: ERROR {error}", flush=True)
        print("FAIL gain check: a file could not be read or the model stopped", flush=True)
        return 1
    if report.errors:
        print(f"FAIL gain check: {report.errors} mismatches", flush=True)
        return 1
    print("PASS gain check", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
