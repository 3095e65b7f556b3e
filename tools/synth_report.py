#!/usr/bin/env python3
"""Synthesis report check and summary"""

import argparse
import re
import sys
from collections import OrderedDict
from pathlib import Path

# Messages of the synthesis tool that the summary reads
FLOW_FIGURES = re.compile(
    r"\[FLOW-040\] (\d+) cells, (\d+) of them registers, area ([\d.]+); "
    r"the clock of (\d+) ps is (met with|missed by) (\d+) ps")
FLOW_OUT_OF_REACH = "[FLOW-042]"
FLOW_LOOSE = "[FLOW-041]"
FLOW_LATEST = re.compile(r"\[FLOW-046\] the latest path runs from (\S+) to (\S+?);")
SDC_FAILED = "[SDC-002]"
ENDPOINT = re.compile(r"^Endpoint (\S+), slack (-?[\d.]+), from (\S+)")
CELL_ROW = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+(\S+)\s*$")
TOTAL_ROW = re.compile(r"^\s*(\d+)\s+([\d.]+)\s+cells\s*$")
UNITS_SHOWN = 12


class ReportError(Exception):
    pass


def read(path):
    if not path.is_file():
        raise ReportError(f"missing report {path}")
    text = path.read_text()
    if not text.strip():
        raise ReportError(f"empty report {path}")
    return text


def value_line(text, key, path):
    match = re.search(rf"^{key}\s+(-?[\d.]+|none)\s*$", text, re.M)
    if not match:
        raise ReportError(f"no '{key}' line in {path}")
    return match.group(1)


def unit_of(pin):
    # Drop the register bit and the array indexes, keep the instance path
    name = pin.rsplit("/", 1)[0]
    parts = re.sub(r"\[\d+\]", "", name).split(".")
    return ".".join(parts[:-1]) if len(parts) > 1 else "(top)"


def parse_log(log_path):
    text = read(log_path)
    errors = [line for line in text.splitlines() if line.startswith("ERROR")]
    if errors:
        raise ReportError(f"synthesis errors in {log_path}: {errors[0]}")
    sdc_failures = [line for line in text.splitlines() if SDC_FAILED in line]
    if sdc_failures:
        raise ReportError(f"a constraint could not be applied: {sdc_failures[0]}")
    match = FLOW_FIGURES.search(text)
    if not match:
        raise ReportError(f"no figures line in {log_path}")
    slack = int(match.group(6)) * (1 if match.group(5) == "met with" else -1)
    latest = FLOW_LATEST.search(text)
    return {
        "cells": int(match.group(1)),
        "registers": int(match.group(2)),
        "area": float(match.group(3)),
        "period": int(match.group(4)),
        "estimate_slack": slack,
        "out_of_reach": FLOW_OUT_OF_REACH in text,
        "loose": FLOW_LOOSE in text,
        "latest": (latest.group(1), latest.group(2)) if latest else None,
    }


def parse_cells(path):
    text = read(path)
    total = None
    cells = {}
    for line in text.splitlines():
        found = TOTAL_ROW.match(line)
        if found:
            total = (int(found.group(1)), float(found.group(2)))
            continue
        found = CELL_ROW.match(line)
        if found:
            cells[found.group(3)] = cells.get(found.group(3), 0) + int(found.group(1))
    if total is None:
        raise ReportError(f"no cell total in {path}")
    return total, cells


def parse_endpoints(path):
    text = read(path)
    endpoints = []
    for line in text.splitlines():
        found = ENDPOINT.match(line)
        if found:
            endpoints.append((float(found.group(2)), found.group(1), found.group(3)))
        elif line.strip() and not line.startswith("#"):
            raise ReportError(f"unparsed line in {path}: {line}")
    return endpoints


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--dir", required=True, type=Path)
    parser.add_argument("--log", required=True, type=Path)
    parser.add_argument("--top", required=True)
    parser.add_argument("--macro", action="append", default=[],
                        help="expected macro count as cell:count")
    parser.add_argument("--period", type=int, required=True, help="the stated clock period in ps")
    args = parser.parse_args()

    failures = []
    try:
        figures = parse_log(args.log)
        results = read(args.dir / "results.txt")
        ideal_wns = value_line(results, "worst slack", args.dir / "results.txt")
        ideal_tns = value_line(results, "total negative slack", args.dir / "results.txt")
        (total_cells, total_area), cells = parse_cells(args.dir / "cells.txt")
        endpoints = parse_endpoints(args.dir / "endpoints.txt")
        read(args.dir / "paths.txt")
        read(args.dir / "estimate.txt")
        if not (args.dir / "netlist.v").is_file():
            raise ReportError("missing netlist")
    except ReportError as error:
        print(f"FAIL synth {args.top}: {error}")
        return 1

    if total_cells != figures["cells"]:
        failures.append(f"cell count {total_cells} differs from the log's {figures['cells']}")

    lines = [
        f"top {args.top}",
        f"cells {total_cells}",
        f"registers {figures['registers']}",
        f"area_um2 {total_area:.1f}",
    ]

    # Count the macros
    macro_names = sorted({entry.split(":")[0] for entry in args.macro}
                         | {name for name in cells if name.startswith("fake")})
    macro_total = 0
    for name in macro_names:
        count = cells.get(name, 0)
        macro_total += count
        lines.append(f"macro {name} {count}")
    lines.append(f"macros {macro_total}")
    for entry in args.macro:
        name, expected = entry.split(":")
        if cells.get(name, 0) != int(expected):
            failures.append(f"{name}: {cells.get(name, 0)} placed, {expected} expected")

    # Give both slacks
    lines.append(f"period_ps {figures['period']}")
    lines.append(f"wns_estimate_ps {figures['estimate_slack']}")
    lines.append(f"wns_ideal_ps {ideal_wns}")
    lines.append(f"tns_ideal_ps {ideal_tns}")
    if figures["latest"]:
        lines.append(f"latest_path {figures['latest'][0]} -> {figures['latest'][1]}")
    if figures["period"] != args.period:
        failures.append(f"the clock is {figures['period']} ps, not the stated {args.period} ps")
    if figures["out_of_reach"]:
        lines.append("clock_relaxed yes (the whole clock was relaxed for one far path)")
        failures.append("the clock was out of reach and was relaxed as a whole")
    if figures["estimate_slack"] < 0:
        failures.append(f"the clock is missed by {-figures['estimate_slack']} ps")

    # Rank the units by their worst endpoint
    worst = OrderedDict()
    for slack, end, start in sorted(endpoints):
        unit = unit_of(end)
        if unit not in worst:
            worst[unit] = (slack, end, start)
    failing_units = [unit for unit, (slack, _, _) in worst.items() if slack < 0]
    lines.append(f"units_failing_ideal {len(failing_units)}")
    for unit, (slack, end, start) in list(worst.items())[:UNITS_SHOWN]:
        lines.append(f"unit {slack:8.1f} {unit}  end {end}  start {start}")

    summary = "\n".join(lines) + "\n"
    (args.dir / "summary.txt").write_text(summary)
    print(summary, end="")
    print(f"synth {args.top}: {total_cells} cells, area {total_area:.1f} um2, {macro_total} macros, "
          f"WNS {figures['estimate_slack']} ps by the layout estimate, "
          f"{ideal_wns} ps by ideal clocks before repair")
    for failure in failures:
        print(f"failed: {failure}")
    print(f"{'PASS' if not failures else 'FAIL'} synth {args.top}")
    return 0 if not failures else 1


if __name__ == "__main__":
    sys.exit(main())
