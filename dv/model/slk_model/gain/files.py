"""Case and run files of the gain testbench."""

from ..analyzer import files as analyzer_files
from ..analyzer.files import (is_reset, read_accesses, read_beats, read_case_json, read_irq, split_segments,
                              write_accesses, write_beats, write_case_json, write_irq)
from ..analyzer.model import Access
from . import spec

__all__ = ["Access", "CommandWriter", "is_reset", "read_accesses", "read_beats", "read_case_json", "read_codes",
           "read_irq", "split_segments", "write_accesses", "write_beats", "write_case_json", "write_codes",
           "write_irq", "parse_codes", "format_codes", "APB_LOG", "BEATS_LOG", "IRQ_LOG", "CODES_LOG"]

BEATS_LOG = "beats_log.txt"
APB_LOG = "gain_apb.txt"
IRQ_LOG = "irq.txt"
CODES_LOG = "codes_log.txt"

CODE_DIGITS = spec.CHANNELS * spec.CODE_BITS // 4


def format_codes(codes):
    """The 256-bit gain_code in hex, channel 15 first."""
    return "".join(f"{code:04x}" for code in reversed(codes))


def parse_codes(text):
    return tuple(int(text[4 * (spec.CHANNELS - 1 - index):4 * (spec.CHANNELS - index)], 16)
                 for index in range(spec.CHANNELS))


def parse_code_line(fields, number, path):
    if len(fields) != 3 or len(fields[1]) != 4 or len(fields[2]) != CODE_DIGITS:
        raise ValueError(f"{path}:{number}: unparsed code line")
    try:
        return int(fields[0]), int(fields[1], 16), parse_codes(fields[2])
    except ValueError:
        raise ValueError(f"{path}:{number}: unparsed code line") from None


def read_codes(path):
    """Strobe clocks of every reset segment as (clock, mask, codes), codes[c] for channel c."""
    return split_segments(path, parse_code_line)


def write_codes(path, segments):
    with open(path, "w") as handle:
        for index, strobes in enumerate(segments):
            if index:
                handle.write("RESET\n")
            for clock, mask, codes in strobes:
                handle.write(f"{clock} {mask:04x} {format_codes(codes)}\n")


class CommandWriter(analyzer_files.CommandWriter):
    """cmds.txt for the gain testbench, every access at an explicit clock with the same four clocks."""

    def access(self, write, address, data=0, strobe=0xF):
        clocks = spec.access_clocks(address)
        setup = self.clock
        access = Access(setup, setup + clocks - 1, write, address, data & 0xFFFFFFFF, strobe)
        self.planned[-1].append(access)
        self.pending.append((len(self.lines), access))
        self.lines.append(None)
        self.clock = setup + clocks
        return access

    @staticmethod
    def mapped(address):
        return spec.is_mapped(address)
