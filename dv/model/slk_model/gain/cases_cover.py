"""Gain engine cases for coverage: python -m slk_model.gain.cases_cover <name> <folder>."""

import argparse
import sys

from . import spec
from .cases import Case, address, start

CASES = {}


def case(function):
    CASES[function.__name__] = function
    return function


def sides_ending(left, right, last):
    """Sides of one batch in random order, the last record on the side given (0 left, 1 right)."""
    sides = [0] * (left - (last == 0)) + [1] * (right - (last == 1))
    return sides, last


def merge(test, queues):
    """Interleave lists of records at random, each list kept in its own order."""
    queues = [list(queue) for queue in queues if queue]
    items = []
    while queues:
        index = int(test.rng.integers(0, len(queues)))
        items.append(queues[index].pop(0))
        if not queues[index]:
            queues.pop(index)
    return items


def batch_items(test, channel, peak, half_width, left, right, last):
    sides, last = sides_ending(left, right, last)
    test.rng.shuffle(sides)
    return [(channel, test.window_energy(peak, half_width, side)) for side in sides + [last]]


# Deadband
@case
def deadband_edges(seed=1):
    test = Case("deadband_edges", seed)
    test.meta["checks"] = ["|e| at DEADBAND locks and the next even |e| acts, for either sign",
                           "the last record of the batch on either side", "an odd DEADBAND",
                           "DEADBAND at the batch size and at its largest value"]
    peak, half_width = 6000, 400
    channels = (0, 1, 2, 3)
    for channel in channels:
        test.channel(channel, peak=peak, half_width=half_width)

    for deadband in (4, 5, 3, 16, 0xFFFF):
        start(test, track=0x000F, batch_log2=4, loop_gain=20, loop_shift=2, settle=0, run_limit=0,
              deadband=deadband)
        locked = deadband - deadband % 2 if deadband < 16 else 16
        imbalances = sorted({locked, -locked, min(locked + 2, 16), -min(locked + 2, 16)})
        clock = test.clock + 4
        for round_index in range(2):
            # Every imbalance with its last record on each side, in a different order per channel
            queues = []
            for channel in channels:
                plan = [(imbalance, last) for imbalance in imbalances for last in (0, 1)
                        if not (imbalance == 16 and last == 0) and not (imbalance == -16 and last == 1)]
                order = test.rng.permutation(len(plan))
                items = []
                for index in order:
                    imbalance, last = plan[int(index)]
                    items.extend(batch_items(test, channel, peak, half_width, (16 - imbalance) // 2,
                                             (16 + imbalance) // 2, last))
                queues.append(items)
            clocks = test.records(merge(test, queues), start=max(clock, test.free_beat()), busy=0.7, longest=4)
            test.at(max(test.clock, clocks[len(clocks) // 2]))
            for channel in channels:
                test.read_channel(channel, ("STATE", "LAST"))
            clock = clocks[-1] + 20 * (round_index + 1)
        test.after_stream(20)
        for channel in channels:
            test.read_channel(channel, ("STATE", "LAST", "CODE", "BATCHES"))
        test.read(spec.COUNTER_OFFSET["UPDATES"])
        test.ctrl(False)
        test.track(0)
    test.finish()
    return test


# Run guard
@case
def run_saturation(seed=1):
    test = Case("run_saturation", seed)
    test.meta["checks"] = ["RUN holds at 255 with the guard off, for either sign",
                           "a sign change and a locked batch after a saturated run",
                           "the guard fires at RUN_LIMIT 255", "updates that move only the fraction"]
    peak, half_width = 20000, 1500
    for channel in (6, 7):
        test.channel(channel, peak=peak, half_width=half_width)

    def batches(plans):
        """Batches of channels 6 and 7 side by side, plans of (left, right) per channel."""
        queues = [[], []]
        for plan6, plan7 in plans:
            for queue, channel, (left, right) in ((queues[0], 6, plan6), (queues[1], 7, plan7)):
                queue.extend(batch_items(test, channel, peak, half_width, left, right,
                                         int(test.rng.integers(0, 2)) if left and right else int(right > 0)))
        return test.records(merge(test, queues), start=max(test.clock + 4, test.free_beat()), busy=0.8,
                            longest=3)

    def read_states():
        test.read(address(6, spec.STATE))
        test.read(address(7, spec.STATE))

    # Guard off: 253 batches, then past 255 one batch at a time
    start(test, track=0x00C0, batch_log2=4, loop_gain=1, loop_shift=4, settle=0, run_limit=0)
    clocks = batches([((0, 16), (15, 1))] * 253)
    test.at(max(test.clock, clocks[-1] + 10))
    read_states()
    for _batch in range(4):
        clocks = batches([((0, 16), (15, 1))])
        test.at(max(test.clock, clocks[-1] + 10))
        read_states()

    # A change of sign, a locked batch, then the first sign again
    for plan in (((16, 0), (1, 15)), ((8, 8), (8, 8)), ((2, 14), (14, 2))):
        clocks = batches([plan])
        test.at(max(test.clock, clocks[-1] + 10))
        read_states()
    test.read(spec.COUNTER_OFFSET["LOST_PEAKS"])
    test.read(address(6, spec.CODE))

    # Guard at 255: the 255th batch of a run is held
    test.ctrl(False)
    start(test, track=0x00C0, masks=spec.IRQ_LOST, run_limit=255)
    clocks = batches([((1, 15), (16, 0))] * 254)
    test.at(max(test.clock, clocks[-1] + 10))
    read_states()
    test.read(spec.STATUS)
    for _batch in range(2):
        clocks = batches([((1, 15), (16, 0))])
        test.at(max(test.clock, clocks[-1] + 10))
        read_states()
        test.read(spec.STATUS)
    test.read(spec.COUNTER_OFFSET["LOST_PEAKS"])
    test.finish()
    return test


def main(argv=None):
    parser = argparse.ArgumentParser(description="Write the files of one gain engine coverage case.")
    parser.add_argument("name", help="case name, or list")
    parser.add_argument("folder", nargs="?")
    parser.add_argument("--seed", type=int)
    args = parser.parse_args(argv)
    if args.name == "list":
        print("\n".join(sorted(CASES)))
        return 0
    if args.name not in CASES or not args.folder:
        print(f"cases: unknown case '{args.name}' or no folder", file=sys.stderr)
        return 2
    builder = CASES[args.name]
    test = builder() if args.seed is None else builder(args.seed)
    return test.save(args.folder)


if __name__ == "__main__":
    sys.exit(main())
