"""Case and run files of the filter testbench."""

import os

from ..analyzer.files import (is_reset, read_beats, read_case_json, read_irq, split_segments, write_beats,
                              write_case_json, write_irq)
from ..analyzer.model import Access
from ..gain import files as gain_files
from . import spec

__all__ = ["Access", "CommandWriter", "is_reset", "read_accesses", "read_beats", "read_case_json", "read_irq",
           "read_ready", "split_segments", "write_accesses", "write_beats", "write_case_json",
           "write_irq", "write_ready", "write_source", "APB_LOG", "BEATS_LOG", "IRQ_LOG", "OUT_LOG", "READY_LOG",
           "SOURCE_FILE"]

BEATS_LOG = "beats_log.txt"
OUT_LOG = "out_beats.txt"
APB_LOG = "filter_apb.txt"
IRQ_LOG = "irq.txt"
READY_LOG = "ready_log.txt"
SOURCE_FILE = "source.txt"

read_accesses = gain_files.read_accesses
write_accesses = gain_files.write_accesses


def parse_ready(fields, number, path):
    if len(fields) != 3 or fields[1] not in ("0", "1") or fields[2] not in ("0", "1"):
        raise ValueError(f"{path}:{number}: unparsed ready line")
    return int(fields[0]), int(fields[1]), int(fields[2])


def read_ready(path):
    """Changes of (s_axis_tready, m_axis_tready) as (clock, input ready, output ready) per reset segment."""
    return split_segments(path, parse_ready)


def write_ready(path, segments):
    with open(path, "w") as handle:
        for index, changes in enumerate(segments):
            if index:
                handle.write("RESET\n")
            for clock, input_ready, output_ready in changes:
                handle.write(f"{clock} {input_ready} {output_ready}\n")


def write_source(folder, percent, longest):
    with open(os.path.join(folder, SOURCE_FILE), "w") as handle:
        handle.write(f"gaps {percent} {longest}\n")


class CommandWriter(gain_files.CommandWriter):
    """cmds.txt for the filter testbench, every access at an explicit clock with the same four clocks."""

    def access(self, write, address, data=0, strobe=0xF):
        clocks = spec.access_clocks(address)
        setup = self.clock
        access = Access(setup, setup + clocks - 1, write, address, data & 0xFFFFFFFF, strobe)
        self.planned[-1].append(access)
        self.pending.append((len(self.lines), access))
        self.lines.append(None)
        self.clock = setup + clocks
        return access

    def ready(self, percent):
        """Output ready percentage from this clock on; the command takes one clock."""
        self.lines.append(f"{self.clock} READY {percent}")
        self.readies[-1].append((self.clock, percent))
        self.clock += 1

    def reset(self, clocks):
        super().reset(clocks)
        self.readies.append([])

    def reset_in_access(self, offset, clocks):
        access = super().reset_in_access(offset, clocks)
        self.readies.append([])
        return access

    @property
    def readies(self):
        if not hasattr(self, "_readies"):
            self._readies = [[]]
        return self._readies

    @staticmethod
    def mapped(address):
        return spec.is_mapped(address)
