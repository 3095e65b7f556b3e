"""Case and run files of the analyzer testbench."""

import json
import os

from . import spec
from .model import Access


def is_reset(text):
    return text.lstrip("#").strip().upper() == "RESET"


def split_segments(path, parse):
    """Lines of a log split at RESET marker lines, each parsed by parse(fields, number)."""
    segments = [[]]
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if is_reset(text):
                segments.append([])
                continue
            if text.startswith("#"):
                continue
            segments[-1].append(parse(text.split(), number, path))
    return segments


def parse_beat(fields, number, path):
    if len(fields) != 3 or fields[1] not in ("0", "1") or len(fields[2]) != 32:
        raise ValueError(f"{path}:{number}: unparsed beat line")
    return int(fields[0]), int(fields[1]), int(fields[2], 16)


def read_beats(path):
    return split_segments(path, parse_beat)


def write_beats(path, segments):
    with open(path, "w") as handle:
        for index, beats in enumerate(segments):
            if index:
                handle.write("RESET\n")
            for clock, last, data in beats:
                handle.write(f"{clock} {last} {data:032x}\n")


def parse_access(fields, number, path):
    if len(fields) != 7 or fields[2] not in ("W", "R") or fields[6] not in ("0", "1"):
        raise ValueError(f"{path}:{number}: unparsed access line")
    return Access(setup=int(fields[0]), ready=int(fields[1]), write=fields[2] == "W",
                  address=int(fields[3], 16), data=int(fields[4], 16), strobe=int(fields[5], 16),
                  error=fields[6] == "1", line=number)


def read_accesses(path):
    return split_segments(path, parse_access)


# Last field of an access line that a reset cut off
ABANDONED = "abandoned"


def write_accesses(path, segments):
    """Access log lines, with an access that reset abandoned (abandoned set) ending in ABANDONED."""
    with open(path, "w") as handle:
        for index, accesses in enumerate(segments):
            if index:
                handle.write("RESET\n")
            for access in accesses:
                kind = "W" if access.write else "R"
                abandoned = getattr(access, "abandoned", False)
                data = 0 if abandoned and not access.write else access.data
                end = ABANDONED if abandoned else int(bool(access.error))
                handle.write(f"{access.setup} {access.ready} {kind} 0x{access.address:04x} "
                             f"0x{data:08x} 0x{access.strobe:x} {end}\n")


def parse_irq(fields, number, path):
    if len(fields) != 2 or fields[1] not in ("0", "1"):
        raise ValueError(f"{path}:{number}: unparsed irq line")
    return int(fields[0]), int(fields[1])


def read_irq(path):
    return split_segments(path, parse_irq)


def write_irq(path, segments):
    with open(path, "w") as handle:
        for index, changes in enumerate(segments):
            if index:
                handle.write("RESET\n")
            for clock, value in changes:
                handle.write(f"{clock} {value}\n")


class CommandWriter:
    """cmds.txt in the sequencer's language, with every access at an explicit clock."""

    def __init__(self):
        self.lines = []
        self.clock = 0
        self.segment = 0
        self.planned = [[]]
        self.resets = []
        self.pending = []

    def at(self, clock):
        if clock < self.clock:
            raise ValueError(f"command at clock {clock} would overlap the one before (free at {self.clock})")
        self.clock = clock
        return self

    def wait(self, clocks):
        self.clock += clocks
        return self

    def comment(self, text):
        self.lines.append(f"# {text}")

    def access(self, write, address, data=0, strobe=0xF):
        """Schedule one access; the planned entry carries the clocks the model needs."""
        clocks = spec.access_clocks(address)
        setup = self.clock
        access = Access(setup, setup + clocks - 1, write, address, data & 0xFFFFFFFF, strobe)

        # Give an access to an unmapped or unaligned address room for either wait-state count
        if address & 3 or not self.mapped(address):
            clocks = spec.HISTOGRAM_CLOCKS + 2
        self.planned[-1].append(access)
        self.pending.append((len(self.lines), access))
        self.lines.append(None)
        self.clock = setup + clocks
        return access

    @staticmethod
    def mapped(address):
        return address <= spec.PRESET_HI or spec.COUNTER_BASE <= address < spec.COUNTER_END or \
            spec.is_histogram_window(address)

    def write(self, address, data, strobe=0xF):
        return self.access(True, address, data, strobe)

    def read(self, address):
        return self.access(False, address)

    def reset(self, clocks):
        self.lines.append(f"{self.clock} RESET {clocks}")
        self.resets.append(self.clock)
        self.clock = 0
        self.planned.append([])

    def end(self):
        self.lines.append(f"{self.clock} END")

    def resolve(self):
        """Fill in W or WE and RL or RE once the model has judged every planned access."""
        for line_index, access in self.pending:
            if access.expect_error is None:
                raise ValueError(f"{access.describe()} was not judged by the model")
            if access.write:
                op = "WE" if access.expect_error else "W"
                tail = "" if access.strobe == 0xF else f" 0x{access.strobe:x}"
                text = f"{op} 0x{access.address:04x} 0x{access.data:08x}{tail}"
            else:
                text = f"{'RE' if access.expect_error else 'RL'} 0x{access.address:04x}"
            self.lines[line_index] = f"{access.setup} {text}"

    def save(self, path):
        self.resolve()
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def write_case_json(path, meta):
    with open(path, "w") as handle:
        json.dump(meta, handle, indent=1, sort_keys=True)


def read_case_json(folder):
    path = os.path.join(folder, "case.json")
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return json.load(handle)
