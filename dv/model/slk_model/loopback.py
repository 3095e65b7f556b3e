"""Stand-in for the testbench logs, made from the model itself, to exercise the checker."""

import os
import sys

from . import block
from . import check
from . import files
from . import spec


def emulate(casedir):
    data, valid, over = files.read_stim(os.path.join(casedir, "stim.hex"))
    commands = files.read_commands(os.path.join(casedir, "cmds.txt"))
    model = block.BlockModel(data, valid, over, commands, verbose=False).run()
    for segment in model.segments:
        segment.rtl_records = []
        out = 0
        for record in segment.records:
            if record.get("class_unknown") and not segment.final:
                continue
            out = max(out + 4, record["ts_clock"] + spec.L_REL + 2)
            if not segment.final and out >= segment.length:
                break
            record["out"] = out
            segment.rtl_records.append(record)
    files.write_records(os.path.join(casedir, "records.txt"), [segment.rtl_records for segment in model.segments])
    report = check.Report()
    checker = check.Checker(casedir, report)
    checker.model = model
    with open(os.path.join(casedir, "apb.txt"), "w") as handle:
        for segment in model.segments:
            if segment.index:
                handle.write("# RESET\n")
            for start, op, args, _line in segment.reads:
                address = args[0]
                kind = block.decode(address)
                value = 0
                if kind is not None and kind[0] == "counter" and kind[2] < spec.COUNTER_OFFSETS["LIVE_LO"]:
                    value = nominal_count(checker, segment, kind[1], kind[2], start + check.READ_CLOCK)
                elif kind is not None:
                    expectation = checker.expect(segment, kind, start + check.READ_CLOCK, [], None)
                    if expectation is not None:
                        if expectation.kind == "exact":
                            value = expectation.value & expectation.mask
                        elif expectation.kind == "set":
                            value = sorted(expectation.values)[0] & expectation.mask
                        elif expectation.kind == "range":
                            value = expectation.low
                handle.write(f"{start + 3} {address:04x} {value:08x} {int(kind is None)}\n")


def nominal_count(checker, segment, channel, offset, clock):
    """Counter value with every increment placed in the middle of its window, so that each one
    lands in exactly one snapshot and the sums stay consistent."""
    when, start = checker.snapshot_window(segment, clock)
    if when is None:
        return 0
    name = next(key for key, value in spec.COUNTER_OFFSETS.items() if value == offset)
    times = checker.counter_times(segment, channel, name)
    return sum(1 for low, high in times if start <= (low + high) // 2 <= when - 1)


if __name__ == "__main__":
    emulate(sys.argv[1])
