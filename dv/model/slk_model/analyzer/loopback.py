"""Stand-in run logs from the model: python -m slk_model.analyzer.loopback <case folder> <run folder>.

The logs exercise the checker and the measurements without a simulation. Every
open choice is taken at its earliest: DONE at the engines' least time, counters
and LOST with no latency.
"""

import argparse
import os
import sys

from .. import files as top_files
from .. import spec
from . import files
from . import spec as analyzer_spec
from .model import Access, SegmentModel


def plan_segments(case_folder):
    """Accesses and transferred beats of a case, segment by segment, from cmds.txt and beats.txt."""
    analyzer_commands = os.path.join(case_folder, "analyzer_cmds.txt")
    if os.path.exists(analyzer_commands):
        commands = top_files.read_commands(analyzer_commands)
        beat_segments = record_beats(os.path.join(case_folder, "records.txt"))
    else:
        commands = top_files.read_commands(os.path.join(case_folder, "cmds.txt"))
        beat_segments = files.read_beats(os.path.join(case_folder, "beats.txt"))
    segments = [[]]
    limits = []
    for clock, op, args, line in commands:
        if op in ("W", "WE", "RL", "RE"):
            write = op in ("W", "WE")
            address = args[0]
            data = args[1] if write else 0
            strobe = args[2] if write and len(args) > 2 else 0xF
            length = 6 if 0x1000 <= address < 0x2000 and address & 3 == 0 else 4
            segments[-1].append(Access(clock, clock + length - 1, write, address, data, strobe, line=line))
        elif op == "RESET":
            limits.append(clock)
            segments.append([])
    transferred = []
    for index, beats in enumerate(beat_segments):
        previous = -1
        kept = []
        for clock, last, data in beats:
            clock = max(clock, previous + 1)
            if index < len(limits) and clock >= limits[index]:
                break
            kept.append((clock, last, data))
            previous = clock
        transferred.append(kept)
    return segments, transferred


def record_beats(path):
    """Beats of the records a readout took, from the discriminator's records.txt."""
    segments = []
    for records in top_files.read_records(path):
        beats = []
        for record in records:
            first, second = spec.pack_record(record)
            clock = max(record["out"], beats[-1][0] + 1 if beats else 0)
            beats += [(clock, 0, first), (clock + 1, 1, second)]
        segments.append(beats)
    return segments


class EarliestModel(SegmentModel):
    def done_bounds(self, cycle):
        low, _high = super().done_bounds(cycle)
        return low, low


def loopback(case_folder, run_folder):
    os.makedirs(run_folder, exist_ok=True)
    segments, transferred = plan_segments(case_folder)
    meta = files.read_case_json(case_folder) or {}
    irq = []
    for accesses, beats in zip(segments, transferred):
        model = EarliestModel(beats, accesses, observed=False,
                              bin_width=meta.get("bin_width", analyzer_spec.BIN_WIDTH)).run()
        for access in accesses:
            access.error = access.expect_error
            if not access.write:
                expect = access.expect
                if expect.kind == "exact":
                    access.data = expect.value
                elif expect.kind == "range":
                    access.data = expect.high
                elif expect.kind == "choice":
                    access.data = expect.choices[0]
                else:
                    access.data = 0
        chosen = {cycle: low for cycle, low, _high in model.done_windows()}
        irq.append(model.irq_changes(0, chosen, 1 << 62))
    files.write_accesses(os.path.join(run_folder, "analyzer_apb.txt"), segments)
    files.write_beats(os.path.join(run_folder, "beats_log.txt"), transferred)
    files.write_irq(os.path.join(run_folder, "irq.txt"), irq)
    for name in ("cmds.txt", "beats.txt", "case.json", "analyzer_cmds.txt"):
        target = os.path.join(run_folder, name)
        if not os.path.exists(target) and os.path.exists(os.path.join(case_folder, name)):
            os.symlink(os.path.abspath(os.path.join(case_folder, name)), target)
    with open(os.path.join(run_folder, "run.log"), "w") as handle:
        handle.write("PASS loopback from the model\n")


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write stand-in run logs from the model.")
    parser.add_argument("case_folder")
    parser.add_argument("run_folder")
    args = parser.parse_args(argv)
    loopback(args.case_folder, args.run_folder)
    print(f"loopback: logs written to {args.run_folder}", flush=True)
    return 0


if __name__ == "__main__":
    sys.exit(main())
