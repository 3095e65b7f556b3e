"""Readers and writers of the files shared with the top-level testbench."""

import json
import os

import numpy as np

from . import spec


def write_stim(path, data, valid, over):
    """stim.hex: one line per clock, lane 0 first."""
    words = (valid.astype(np.int64) << 15) | (over.astype(np.int64) << 14) | (data & 0x3FFF)
    with open(path, "w") as handle:
        for column in words.T:
            handle.write(" ".join(f"{int(word):04x}" for word in column))
            handle.write("\n")


def read_stim(path):
    rows = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) != spec.NUM_CHANNELS:
                raise ValueError(f"{path}:{number}: expected {spec.NUM_CHANNELS} words")
            rows.append([int(field, 16) for field in fields])
    words = np.array(rows, dtype=np.int64).T
    return words & 0x3FFF, (words >> 15) & 1 == 1, (words >> 14) & 1 == 1


def parse_number(text):
    return int(text, 0)


def read_commands(path):
    """Commands as (clock, op, args) in file order."""
    commands = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            line = line.split("#", 1)[0].strip()
            if not line:
                continue
            fields = line.split()
            if len(fields) < 2:
                raise ValueError(f"{path}:{number}: unparsed command '{line}'")
            clock = parse_number(fields[0])
            op = fields[1].upper()
            args = [parse_number(field) for field in fields[2:]]
            commands.append((clock, op, args, number))
    return commands


class CommandWriter:
    """Builds cmds.txt with the start clock of every command tracked."""

    def __init__(self):
        self.lines = []
        self.clock = 0

    def at(self, clock):
        self.clock = max(self.clock, clock)
        return self

    def wait(self, clocks):
        self.clock += clocks
        return self

    def comment(self, text):
        self.lines.append(f"# {text}")

    def _emit(self, text, duration):
        self.lines.append(f"{self.clock} {text}")
        self.clock += duration

    def write(self, address, data, strobe=None):
        tail = f" 0x{strobe:x}" if strobe is not None else ""
        self._emit(f"W 0x{address:04x} 0x{data & 0xFFFFFFFF:08x}{tail}", 4)

    def write_error(self, address, data, strobe=None):
        tail = f" 0x{strobe:x}" if strobe is not None else ""
        self._emit(f"WE 0x{address:04x} 0x{data & 0xFFFFFFFF:08x}{tail}", 4)

    def read(self, address, expected, mask=0xFFFFFFFF):
        self._emit(f"R 0x{address:04x} 0x{expected & 0xFFFFFFFF:08x} 0x{mask:08x}", 4)

    def read_error(self, address):
        self._emit(f"RE 0x{address:04x}", 4)

    def read_log(self, address):
        self._emit(f"RL 0x{address:04x}", 4)

    def sync(self, delay=None):
        """Plain SYNC holds the command slot for 8 clocks; SYNC n starts the pulse n clocks later."""
        if delay is None:
            self._emit("SYNC", 8)
        else:
            self._emit(f"SYNC {delay}", 1)

    def ready(self, percent):
        self._emit(f"READY {percent}", 1)

    def reset(self, clocks):
        self.lines.append(f"{self.clock} RESET {clocks}")
        self.clock = 0

    def power_up(self, low, high=None):
        """Power-up reset of low clocks, or of low to high clocks chosen by the seed."""
        if self.lines:
            raise ValueError("POWERUP must be the first command")
        self.lines.append(f"0 POWERUP {low}" + (f" {high}" if high is not None else ""))

    def end(self):
        self._emit("END", 0)

    def save(self, path):
        with open(path, "w") as handle:
            handle.write("\n".join(self.lines) + "\n")


def read_records(path):
    """records.txt as a list of segments, split where the clock count restarts."""
    segments = [[]]
    previous = None
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text:
                continue
            if text.startswith("#"):
                if "RESET" in text.upper():
                    segments.append([])
                    previous = None
                continue
            fields = text.split()
            if len(fields) != 3:
                raise ValueError(f"{path}:{number}: unparsed record line '{text}'")
            clock = int(fields[0])
            beat0 = int(fields[1], 16)
            beat1 = int(fields[2], 16)
            if previous is not None and clock < previous:
                segments.append([])
            previous = clock
            record = spec.unpack_record(beat0, beat1)
            record["out"] = clock
            record["line"] = number
            segments[-1].append(record)
    return segments


def read_apb(path):
    reads = []
    with open(path) as handle:
        for number, line in enumerate(handle, 1):
            text = line.strip()
            if not text or text.startswith("#"):
                continue
            fields = text.split()
            if len(fields) != 4:
                raise ValueError(f"{path}:{number}: unparsed read line '{text}'")
            reads.append({"clock": int(fields[0]), "address": int(fields[1], 16),
                          "data": int(fields[2], 16), "error": int(fields[3], 0), "line": number})
    return reads


def write_records(path, segments):
    """records.txt with a RESET marker line between reset segments, as the testbench writes it."""
    with open(path, "w") as handle:
        for index, records in enumerate(segments):
            if index:
                handle.write("# RESET\n")
            for record in records:
                beat0, beat1 = spec.pack_record(record)
                handle.write(f"{record.get('out', 0)} {beat0:032x} {beat1:032x}\n")


def write_truth(path, truth):
    with open(path, "w") as handle:
        json.dump(truth, handle)


def read_truth(path):
    if not os.path.exists(path):
        return None
    with open(path) as handle:
        return json.load(handle)
