"""Discriminator check of the gain system test: python -m slk_model.gain.system_check <rundir>."""

import argparse
import os
import struct
import sys

import numpy as np

from .. import block
from .. import check as top_check
from .. import files as top_files
from .. import spec as top_spec

LANES_LOG = "lanes.txt"
PULSE_STEPS = 4.0
WORD_MASK = (1 << 64) - 1


def log(text):
    print(f"system check: {text}", flush=True)


def read_words(path):
    """Lines of NUM_CHANNELS hex words as an array of channel rows."""
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if len(fields) != top_spec.NUM_CHANNELS or any(len(field) != 4 for field in fields):
                raise ValueError(f"{path}:{number}: expected {top_spec.NUM_CHANNELS} words of four hex digits")
            rows.append([int(field, 16) for field in fields])
    if not rows:
        raise ValueError(f"{path} holds no lines")
    return np.array(rows, dtype=np.int64).T


def read_lanes_log(path):
    """Gain changes per lane as (line, code, gain) and the sums per lane as (lines, sum, weighted)."""
    changes = [[] for _ in range(top_spec.NUM_CHANNELS)]
    sums = {}
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            fields = line.split()
            if not fields:
                continue
            if fields[0] == "RESTART":
                raise ValueError(f"{path}:{number}: the lanes replayed lines after a reset, which the rebuild "
                                 f"does not cover")
            if fields[0] == "G" and len(fields) == 5:
                lane = int(fields[2])
                gain = struct.unpack("<d", struct.pack("<Q", int(fields[4], 16)))[0]
                changes[lane].append((int(fields[1]), int(fields[3], 16), gain))
            elif fields[0] == "S" and len(fields) == 5:
                sums[int(fields[1])] = (int(fields[2]), int(fields[3], 16), int(fields[4], 16))
            else:
                raise ValueError(f"{path}:{number}: unparsed line '{line.strip()}'")
    if len(sums) != top_spec.NUM_CHANNELS:
        raise ValueError(f"{path} has sums of {len(sums)} lanes, the run ended before the log was closed")
    return changes, sums


def rebuild(folder):
    """The lane words that the testbench drove into slk_top, proved by the sums in its log."""
    base = read_words(os.path.join(folder, "stim.hex"))
    pulse = read_words(os.path.join(folder, "pulse.hex"))
    if base.shape != pulse.shape:
        raise ValueError(f"stim.hex has {base.shape[1]} lines and pulse.hex {pulse.shape[1]}")
    lines = base.shape[1]

    # Past the end the lanes hold the last baseline word, as the model pads, so no pulse may be left there
    if np.any(pulse[:, -1]):
        raise ValueError("pulse.hex ends inside a pulse")
    changes, sums = read_lanes_log(os.path.join(folder, LANES_LOG))
    data = base & 0x3FFF
    valid = (base >> 15) & 1 == 1
    over = (base >> 14) & 1 == 1
    index = np.arange(lines, dtype=np.uint64) + np.uint64(1)
    codes = 0
    for lane in range(top_spec.NUM_CHANNELS):
        steps = changes[lane]
        if not steps or steps[0][0] != 0:
            raise ValueError(f"lane {lane}: no gain logged for line 0")

        # Scale each pulse sample as the lanes do, in the same order of operations
        gain = np.empty(lines)
        for number, (start, _code, value) in enumerate(steps):
            end = steps[number + 1][0] if number + 1 < len(steps) else lines
            if not start < end <= lines:
                raise ValueError(f"lane {lane}: gain lines out of order at line {start}")
            gain[start:end] = value
        codes += len(steps) - 1
        level = data[lane].astype(np.float64) + pulse[lane].astype(np.float64) / PULSE_STEPS * gain

        # Round half away from zero, as a cast of a real to an integer does
        sample = np.floor(level + 0.5)
        over[lane] |= level > top_spec.SAMPLE_MAX + 0.5
        data[lane] = np.minimum(sample, top_spec.SAMPLE_MAX).astype(np.int64)

        # Compare the sums of the driven words with the rebuilt ones
        words = (data[lane] | over[lane].astype(np.int64) << 14 | valid[lane].astype(np.int64) << 15).astype(np.uint64)
        total = int(words.sum(dtype=np.uint64))
        weighted = int((words * index).sum(dtype=np.uint64))
        driven, logged_total, logged_weighted = sums[lane]
        if driven != lines or total != logged_total or weighted & WORD_MASK != logged_weighted:
            raise ValueError(f"lane {lane}: the rebuilt input differs from the driven one ({driven} lines driven "
                             f"of {lines}, sum 0x{total:016x} against 0x{logged_total:016x}, weighted "
                             f"0x{weighted:016x} against 0x{logged_weighted:016x})")
    log(f"{lines} lines of {top_spec.NUM_CHANNELS} lanes rebuilt from the baseline, the pulses and {codes} "
        f"gain changes, and matched to the driven sums")
    return data, valid, over


class SystemChecker(top_check.Checker):
    """The discriminator's checker on the rebuilt input, with the readout's long stalls allowing drops."""

    def path(self, name):
        return os.path.join(self.casedir, "top_cmds.txt" if name == "cmds.txt" else name)

    # The readout's random long stalls (16 to 256 clocks) can fill a queue at this rate, so each
    # run is checked as under a stall: every missing record against a full queue, AFTER_LOSS and DROPPED
    def check_records(self, segment, rtl):
        segment.readies = list(segment.readies) + [(0, 0)]
        return super().check_records(segment, rtl)


def main(argv=None):
    parser = argparse.ArgumentParser(description="Check the discriminator's records of a gain system run")
    parser.add_argument("rundir")
    args = parser.parse_args(argv)
    report = top_check.Report()
    try:
        data, valid, over = rebuild(args.rundir)
        commands = top_files.read_commands(os.path.join(args.rundir, "top_cmds.txt"))
        model = block.BlockModel(data, valid, over, commands).run()
        SystemChecker(args.rundir, report, model).run()
    except (OSError, ValueError) as problem:
        report.error(f"could not check {args.rundir}: {problem}")
    if report.errors:
        print(f"FAIL system check {args.rundir}: {report.errors} mismatches", flush=True)
        return 1
    print(f"PASS system check {args.rundir}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
