"""Compare an analyzer run with the model: python -m slk_model.analyzer.check <run folder>."""

import argparse
import os
import sys

from .. import files as top_files
from . import files
from . import spec
from .model import COUNTER_LAG_MAX, SegmentModel

# Checks that a case without exact drops (a stream that outruns the engines) leaves out
UNFIXED_COUNTERS = ("STORED", "TRIGGERS", "HISTORY_DROPS", "RUN_CLOCKS") + spec.ENGINE_COUNTERS
UNFIXED_STATUS = spec.WARM | spec.LOST


class Report:
    def __init__(self, limit=200):
        self.errors = 0
        self.limit = limit

    def mismatch(self, text):
        self.errors += 1
        if self.errors <= self.limit:
            print(f"check: MISMATCH {text}", flush=True)
        elif self.errors == self.limit + 1:
            print("check: further mismatches not printed", flush=True)

    @staticmethod
    def info(text):
        print(f"check: {text}", flush=True)


def command_plan(path):
    """Clock of every RESET and of END, and the APB accesses of each segment, from the command file."""
    ends = []
    planned = [[]]
    for clock, op, args, line in top_files.read_commands(path):
        if op in ("RESET", "END"):
            ends.append(clock)
            planned.append([])
        elif op in ("W", "WE", "R", "RE", "RL"):
            planned[-1].append((op, args[0], line))
    return ends, planned[:len(ends)]


def check_completed(report, number, planned, accesses):
    """Every planned access has a line in the log, in order, and the log has no other."""
    for index, (op, address, line) in enumerate(planned):
        if index >= len(accesses):
            report.mismatch(f"segment {number}: {len(planned) - index} accesses of the command file, from line "
                            f"{line}, have no line in analyzer_apb.txt (the run ended early)")
            return
        access = accesses[index]
        if access.write != op.startswith("W") or access.address != address:
            report.mismatch(f"segment {number}: analyzer_apb.txt line {access.line} is "
                            f"{'W' if access.write else 'R'} 0x{access.address:04x}, but command line {line} "
                            f"is {op} 0x{address:04x}")
            return
    if len(accesses) > len(planned):
        report.mismatch(f"segment {number}: analyzer_apb.txt has {len(accesses) - len(planned)} accesses "
                        f"beyond the command file's")


def register_name(address):
    for name, offset in spec.CONFIG_OFFSET.items():
        if offset == address:
            return name.upper()
    for name, offset in spec.COUNTER_OFFSET.items():
        if address in (offset, offset + 4):
            return f"{name}_{'HI' if address & 4 else 'LO'}"
    found = spec.histogram_of(address)
    if found:
        return f"{found[0]} bin {found[1]}"
    names = {spec.ID: "ID", spec.VERSION: "VERSION", spec.CTRL: "CTRL", spec.COMMAND: "COMMAND",
             spec.STATUS: "STATUS"}
    return names.get(address, "unmapped")


class SegmentCheck:
    def __init__(self, report, number, beats, accesses, irq, end_clock, exact, bin_width=spec.BIN_WIDTH):
        self.report = report
        self.bin_width = bin_width
        self.number = number
        self.beats = beats
        self.accesses = accesses
        self.irq = irq
        self.end_clock = end_clock
        self.exact = exact
        self.counts = {"reads": 0, "writes": 0, "ranges": 0, "latency": 0, "skipped": 0}

    def where(self, access):
        return (f"segment {self.number} line {access.line}: {'W' if access.write else 'R'} "
                f"0x{access.address:04x} ({register_name(access.address)}) ready at clock {access.ready}")

    def run(self):
        model = SegmentModel(self.beats, self.accesses, observed=True, exact=self.exact,
                             bin_width=self.bin_width).run()
        self.model = model
        for text in model.mismatches:
            self.report.mismatch(f"segment {self.number}: {text}")
        self.check_accesses()
        self.check_latencies()
        self.check_irq()
        self.check_done()
        return model

    def skip(self, access):
        """Reads whose value hangs on drops that the specification leaves open."""
        if self.exact:
            return False
        address = access.address
        if spec.is_histogram_window(address):
            return True
        for name in UNFIXED_COUNTERS:
            if address in (spec.COUNTER_OFFSET[name], spec.COUNTER_OFFSET[name] + 4):
                return True
        return False

    def check_accesses(self):
        report = self.report
        self.latency_reads = {}
        for access in self.accesses:
            # Wait states of mapped, aligned accesses
            if not access.expect_error or access.address & 3 == 0 and SegmentModel.mapped(access.address):
                waits = access.ready - access.setup - 1
                wanted = spec.HISTOGRAM_CLOCKS - 2 if spec.is_histogram_window(access.address) else \
                    spec.REGISTER_CLOCKS - 2
                if waits != wanted:
                    report.mismatch(f"{self.where(access)}: {waits} wait states, expected {wanted}")
            if bool(access.error) != bool(access.expect_error):
                report.mismatch(f"{self.where(access)}: pslverr {int(bool(access.error))}, "
                                f"expected {int(bool(access.expect_error))}")
            if access.write:
                self.counts["writes"] += 1
                continue
            self.counts["reads"] += 1
            expect = access.expect
            if self.skip(access):
                self.counts["skipped"] += 1
                continue
            if access.address == spec.STATUS and not self.exact:
                expect.mask &= ~UNFIXED_STATUS
            if expect.kind == "choice":
                self.latency_reads.setdefault(expect.key, []).append(access)
                continue
            if expect.kind in ("range", "any"):
                self.counts["ranges"] += 1
            if not expect.matches(access.data):
                report.mismatch(f"{self.where(access)}: read 0x{access.data:08x}, expected {expect.describe()}")

    def check_latencies(self):
        """Each counter, and LOST, follows its events with one latency for the whole segment."""
        self.lost_lags = list(range(COUNTER_LAG_MAX + 1))
        for key, reads in self.latency_reads.items():
            scores = []
            for lag in range(COUNTER_LAG_MAX + 1):
                scores.append(sum(1 for access in reads if access.expect.matches(access.data, lag)))
            best = max(scores)
            lags = [lag for lag, score in enumerate(scores) if score == len(reads)]
            self.counts["latency"] += len(reads)
            if key == "LOST":
                self.lost_lags = lags or [scores.index(best)]
            if lags:
                continue
            lag = scores.index(best)
            for access in reads:
                if not access.expect.matches(access.data, lag):
                    self.report.mismatch(f"{self.where(access)}: read 0x{access.data:08x}, expected "
                                         f"0x{access.expect.choices[lag]:08x} (with the latency {lag} that fits "
                                         f"{best} of {len(reads)} {key} reads)")

    def check_irq(self):
        model = self.model
        observed = []
        level = 0
        for clock, value in self.irq:
            if clock >= self.end_clock:
                continue
            if value != level:
                observed.append((clock, value))
                level = value
        if not self.exact:
            self.report.info(f"segment {self.number}: irq not compared, because drops are open in this case")
            return
        windows = model.done_windows()
        options = []
        for cycle, low, high in windows:
            top = self.end_clock if high is None else high
            choices = {low}
            choices.update(clock - 1 for clock, _value in observed if low + 1 <= clock <= top + 1)
            options.append(sorted(choices))
        rises = model.rise_choices([clock - 1 for clock, _value in observed])
        options += rises
        combos = [[]]
        for choices in options:
            combos = [combo + [choice] for combo in combos for choice in choices][:512]
        best = None
        for lag in self.lost_lags:
            for combo in combos:
                chosen = {window[0]: done for window, done in zip(windows, combo)}
                expected = model.irq_changes(lag, chosen, self.end_clock - 2, combo[len(windows):])
                if expected == observed:
                    return
                if best is None:
                    best = expected
        first = next((index for index, pair in enumerate(zip(best, observed)) if pair[0] != pair[1]),
                     min(len(best), len(observed)))
        seen = observed[first] if first < len(observed) else "none"
        wanted = best[first] if first < len(best) else "none"
        self.report.mismatch(f"segment {self.number}: irq change {first + 1} was {seen}, expected {wanted} "
                             f"({len(observed)} changes seen, {len(best)} expected)")

    def check_done(self):
        last_read = max((access.ready for access in self.accesses if not access.write), default=-1)
        for cycle, low, high in self.model.done_windows():
            if high is None and last_read > low + 1000:
                self.report.mismatch(f"segment {self.number}: the cycle started at clock {cycle.start} ended at "
                                     f"clock {cycle.end} and was never seen done")


def final_reads(accesses):
    """The last value read of every counter and bin in a segment."""
    values = {}
    for access in accesses:
        if not access.write and not access.error:
            values[access.address] = access.data
    return values


def check_invariants(report, segment, accesses, drops_at_least=0, bin_width=spec.BIN_WIDTH):
    """Conservation among the last values read; a case that reads everything at the end checks all.

    A histogram with a saturated bin holds fewer increments than were counted, so its sum
    is then only bounded.
    """
    values = final_reads(accesses)
    bin_max = (1 << bin_width) - 1

    def counter(name):
        low = values.get(spec.COUNTER_OFFSET[name])
        high = values.get(spec.COUNTER_OFFSET[name] + 4)
        return None if low is None or high is None else high << 32 | low

    def histogram(name):
        base, bins = {entry[0]: entry[1:] for entry in spec.HISTOGRAMS}[name]
        bins_read = [values.get(base + 4 * index) for index in range(bins)]
        return None if None in bins_read else bins_read

    checked = 0
    selected, stored = counter("SELECTED"), counter("STORED")
    drops, order = counter("HISTORY_DROPS"), counter("ORDER_ERRORS")
    if None not in (selected, stored, drops, order):
        checked += 1
        if selected != stored + drops + order:
            report.mismatch(f"segment {segment}: SELECTED {selected} is not STORED {stored} + HISTORY_DROPS "
                            f"{drops} + ORDER_ERRORS {order}")
    triggers = counter("TRIGGERS")
    for name, total in (("RA", "SUM_RA"), ("A", "SUM_A")):
        bins = histogram(name)
        sums = counter(total)
        if bins is None or triggers is None or sums is None:
            continue
        checked += 1
        saturated = bin_max in bins
        if sum(bins) != triggers and not (saturated and sum(bins) < triggers):
            report.mismatch(f"segment {segment}: the {name} histogram sums to {sum(bins)}, TRIGGERS is {triggers}")
        below = sum(index * count for index, count in enumerate(bins[:-1]))
        if not below + 255 * bins[-1] <= sums:
            report.mismatch(f"segment {segment}: {total} {sums} is below what the {name} histogram holds")
        if bins[-1] == 0 and not saturated and below != sums:
            report.mismatch(f"segment {segment}: {total} {sums} differs from the {name} histogram's sum {below}")
    rossi, pairs = histogram("ROSSI"), counter("ROSSI_PAIRS")
    if rossi is not None and pairs is not None:
        checked += 1
        if sum(rossi) != pairs and not (bin_max in rossi and sum(rossi) < pairs):
            report.mismatch(f"segment {segment}: the Rossi histogram sums to {sum(rossi)}, ROSSI_PAIRS is {pairs}")
    if drops is not None and drops < drops_at_least:
        report.mismatch(f"segment {segment}: HISTORY_DROPS {drops}, but at least {drops_at_least} events "
                        f"could not fit in the history")
    status = values.get(spec.STATUS)
    if drops_at_least and (status is None or not status & spec.LOST):
        report.mismatch(f"segment {segment}: LOST is not set at the end after the history dropped events")
    truncated = counter("ROSSI_TRUNCATED")
    if truncated is not None and triggers is not None and truncated > triggers:
        report.mismatch(f"segment {segment}: ROSSI_TRUNCATED {truncated} exceeds TRIGGERS {triggers}")
    return checked


def check_folder(folder, report=None):
    report = report or Report()
    commands = os.path.join(folder, "analyzer_cmds.txt")
    if not os.path.exists(commands):
        commands = os.path.join(folder, "cmds.txt")
    for path in [os.path.join(folder, name) for name in ("analyzer_apb.txt", "beats_log.txt", "irq.txt",
                                                            "case.json")] + [commands]:
        if not os.path.exists(path):
            report.mismatch(f"{os.path.basename(path)} is missing in {folder}")
            return report, []
    meta = files.read_case_json(folder)
    exact = bool(meta.get("exact", True))
    bin_width = int(meta.get("bin_width", spec.BIN_WIDTH))
    beats = files.read_beats(os.path.join(folder, "beats_log.txt"))
    accesses = files.read_accesses(os.path.join(folder, "analyzer_apb.txt"))
    irq = files.read_irq(os.path.join(folder, "irq.txt"))
    ends, planned = command_plan(commands)
    if not any(op == "END" for _clock, op, _args, _line in top_files.read_commands(commands)):
        report.mismatch(f"{os.path.basename(commands)} has no END")
    segments = len(ends)
    report.info(f"case {meta.get('name')} seed {meta.get('seed')}: {segments} reset segments, "
                f"{'exact' if exact else 'drops open, checked by invariants'}, bins of {bin_width} bits")
    for name, logged in (("beats_log.txt", beats), ("analyzer_apb.txt", accesses), ("irq.txt", irq)):
        if len(logged) != segments:
            report.mismatch(f"{name} has {len(logged)} reset segments, cmds.txt has {segments}")
            return report, []
    models = []
    for number in range(segments):
        check_completed(report, number, planned[number], accesses[number])
        segment = SegmentCheck(report, number, beats[number], accesses[number], irq[number], ends[number], exact,
                               bin_width)
        model = segment.run()
        models.append(model)
        invariants = check_invariants(report, number, accesses[number],
                                      meta.get("drops_at_least", 0) if number == segments - 1 else 0, bin_width)
        counts = segment.counts
        stored = (f"{len(model.stored_times)} events stored, {sum(model.stored_counted)} counted"
                  + ("" if exact else " if nothing were dropped"))
        report.info(f"segment {number}: {len(beats[number])} beats, {len(model.frame_errors)} framing errors, "
                    f"{stored}, {counts['reads']} reads, {counts['writes']} writes")
        report.info(f"segment {number}: {counts['ranges']} reads checked within bounds (live bins, engine counters "
                    f"during a cycle, bins before the first CLEAR), {counts['latency']} reads matched with one "
                    f"latency of up to {COUNTER_LAG_MAX} clocks per counter, {counts['skipped']} not compared, "
                    f"{invariants} conservation checks")
    return report, models


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check an analyzer run against the model.")
    parser.add_argument("folder")
    args = parser.parse_args(argv)
    try:
        report, _models = check_folder(args.folder)
    except (OSError, ValueError) as error:
        print(f"check: ERROR {error}", flush=True)
        print("FAIL analyzer check: a file could not be read", flush=True)
        return 1
    if report.errors:
        print(f"FAIL analyzer check: {report.errors} mismatches", flush=True)
        return 1
    print("PASS analyzer check", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
