#!/usr/bin/env python3
"""Layout sign-off summary of the units and the gate-level checks"""

import argparse
import json
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
CHECKS = ("setup", "hold")
TIMING = re.compile(r"^timing (\S+) (setup|hold) ends (\d+) worst (\S+) tns (-?[\d.]+)$")
NETS = re.compile(r"^nets (\d+) unrouted (\d+)$")
CELLS = re.compile(r"^cells (\d+) macros (\d+) area ([\d.]+) core ([\d.]+) utilization ([\d.]+)$")
CLOCK = re.compile(r"^clock (\S+) period ([\d.]+)$")
FAULTS = re.compile(r"^constraint_faults (\d+)$")
PARASITICS = re.compile(r"^parasitics unannotated (\d+) partial (\d+) dangling (\d+)$")
PORT_DELAYS = re.compile(r"^port_delays (\d+) faults (\d+)$")
LIBRARIES = re.compile(r"^libraries (\S+) (.+)$")
# Lines that name one item each, and the list of the figures that keeps them
LISTED = {"constraint_fault": "fault_lines", "port_delay_fault": "delay_faults", "constraint": "constraints",
          "unrouted_net": None}
# The cell libraries of each corner carry its process corner in their names
CORNER_MARK = {"WC": "_SS_", "BC": "_FF_"}
STEPS = ("synth", "layout", "equivalence")


class Missing(Exception):
    pass


def read_text(path):
    if not path.is_file():
        raise Missing(f"missing {path}")
    return path.read_text()


def read_status(folder, step):
    path = folder / "status" / step
    if not path.is_file():
        return "missing", None
    words = path.read_text().split()
    seconds = int(words[1]) if len(words) > 1 and words[1].isdigit() else None
    return (words[0] if words else "missing"), seconds


def read_signoff(path):
    text = read_text(path)
    figures = {"timing": {}, "clocks": {}, "fault_lines": [], "delay_faults": [], "constraints": [],
               "libraries": {}}
    for line in text.splitlines():
        match = TIMING.match(line)
        if match:
            corner, check, ends, worst, tns = match.groups()
            if (corner, check) in figures["timing"]:
                raise Missing(f"repeated {corner} {check} line in {path}")
            figures["timing"][(corner, check)] = (int(ends), None if worst == "none" else float(worst),
                                                  float(tns))
            continue
        match = NETS.match(line)
        if match:
            figures["nets"], figures["unrouted"] = int(match.group(1)), int(match.group(2))
            continue
        match = CELLS.match(line)
        if match:
            figures["cells"], figures["macros"] = int(match.group(1)), int(match.group(2))
            figures["area"], figures["core"] = float(match.group(3)), float(match.group(4))
            figures["utilization"] = float(match.group(5))
            continue
        match = CLOCK.match(line)
        if match:
            figures["clocks"][match.group(1)] = float(match.group(2))
            continue
        match = FAULTS.match(line)
        if match:
            figures["faults"] = int(match.group(1))
            continue
        match = PARASITICS.match(line)
        if match:
            figures["unannotated"] = int(match.group(1)) + int(match.group(2))
            continue
        match = PORT_DELAYS.match(line)
        if match:
            figures["ports"], figures["delay_count"] = int(match.group(1)), int(match.group(2))
            continue
        match = LIBRARIES.match(line)
        if match:
            figures["libraries"][match.group(1)] = match.group(2).split()
            continue
        word, _, rest = line.partition(" ")
        if word in LISTED:
            if LISTED[word]:
                figures[LISTED[word]].append(rest)
            continue
        raise Missing(f"unparsed line in {path}: {line}")
    for key, word in (("nets", "nets"), ("cells", "cells"), ("faults", "constraint_faults"),
                      ("unannotated", "parasitics"), ("ports", "port_delays")):
        if key not in figures:
            raise Missing(f"no {word} line in {path}")
    return figures


def read_drc(path):
    # Every final count of the router, not those of its inner iterations
    metrics = json.loads(read_text(path))
    key = "detailedroute__route__drc_errors"
    if key not in metrics:
        raise Missing(f"no {key} in {path}")
    return sum(int(value) for name, value in metrics.items()
               if name.startswith(key) and "__iter:" not in name)


def unit_summary(build, unit, period, exceptions):
    folder = build / "pnr" / unit
    failures = []
    row = {"unit": unit}
    for step in STEPS:
        status, seconds = read_status(folder, step)
        row[step] = status
        row[f"{step}_s"] = seconds
        if status != "PASS":
            failures.append(f"{unit}: {step} {status}")
    flow = folder / "flow"
    try:
        signoff = read_signoff(flow / "reports" / "asap7" / unit / "base" / "6_signoff.txt")
        row.update(signoff)
        if signoff["nets"] == 0 or signoff["unrouted"] != 0:
            failures.append(f"{unit}: {signoff['unrouted']} of {signoff['nets']} nets unrouted")
        if list(signoff["clocks"].values()) != [period]:
            failures.append(f"{unit}: clocks {signoff['clocks']}, not one clock of the stated {period:.1f} ps")
        if signoff["ports"] == 0 or signoff["delay_count"] != 0 or signoff["delay_faults"]:
            failures.append(f"{unit}: {signoff['delay_count']} port delay faults among {signoff['ports']} ports: "
                            + "; ".join(signoff["delay_faults"][:5]))
        for command in signoff["constraints"]:
            if command not in exceptions:
                failures.append(f"{unit}: constraint not named as a reasoned exception: {command}")
        for corner, mark in CORNER_MARK.items():
            cells = [name for name in signoff["libraries"].get(corner, []) if not name.startswith("fake")]
            if not cells or any(mark not in name for name in cells):
                failures.append(f"{unit}: the {corner} corner's cell libraries are not all {mark.strip('_')}: {cells}")
        ends = {signoff["timing"][key][0] for key in signoff["timing"]}
        if len(ends) > 1:
            failures.append(f"{unit}: the corners and checks time different numbers of ends {sorted(ends)}")
        if signoff["unannotated"] != 0:
            failures.append(f"{unit}: {signoff['unannotated']} drivers without extracted parasitics")
        spef = flow / "results" / "asap7" / unit / "base" / "6_final.spef"
        odb = flow / "results" / "asap7" / unit / "base" / "6_final.odb"
        if not spef.is_file() or not odb.is_file() or spef.stat().st_mtime < odb.stat().st_mtime:
            failures.append(f"{unit}: no extraction of the final layout ({spef})")
        if signoff["faults"] != 0 or signoff["fault_lines"]:
            failures.append(f"{unit}: {signoff['faults']} constraint faults: " + "; ".join(signoff["fault_lines"]))
        for corner in CORNERS:
            for check in CHECKS:
                if (corner, check) not in signoff["timing"]:
                    failures.append(f"{unit}: no {check} timing at {corner}")
                    continue
                ends, worst, tns = signoff["timing"][(corner, check)]
                if ends == 0 or worst is None:
                    failures.append(f"{unit}: no timed ends for {check} at {corner}")
                elif worst < 0:
                    report = flow / "reports" / "asap7" / unit / "base" / f"6_signoff_{corner}_{check}.rpt"
                    failures.append(f"{unit}: {check} slack {worst:.1f} ps at {corner} (path in {report})")
    except Missing as error:
        failures.append(f"{unit}: {error}")
    try:
        row["drc"] = read_drc(flow / "logs" / "asap7" / unit / "base" / "5_2_route.json")
        if row["drc"] != 0:
            failures.append(f"{unit}: {row['drc']} router DRC violations")
    except Missing as error:
        failures.append(f"{unit}: {error}")
    return row, failures


def number(value, digits=1):
    return "-" if value is None else f"{value:.{digits}f}"


def format_rows(rows):
    lines = ["unit                        cells  macros  area_um2  util   "
             "WC_setup_wns/tns   WC_hold_wns/tns   BC_setup_wns/tns   BC_hold_wns/tns  drc  unrouted  "
             "equivalence  layout_s  equivalence_s"]
    for row in rows:
        timing = row.get("timing", {})
        cells = []
        for corner in CORNERS:
            for check in CHECKS:
                ends, worst, tns = timing.get((corner, check), (0, None, None))
                cells.append(f"{number(worst):>8}/{number(tns):<8}")
        lines.append(
            f"{row['unit']:<26} {row.get('cells', '-'):>6} {row.get('macros', '-'):>6}  "
            f"{number(row.get('area')):>8}  {number(row.get('utilization'), 3):>5}  "
            + "  ".join(cells)
            + f"  {row.get('drc', '-'):>3}  {row.get('unrouted', '-'):>8}  {row['equivalence']:>11}  "
            f"{row.get('layout_s') or '-':>8}  {row.get('equivalence_s') or '-':>13}")
    return lines


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--build", type=Path, default=Path("build"))
    parser.add_argument("--unit", action="append", default=[])
    parser.add_argument("--gate-run", action="append", default=[], help="a gate-level run to include")
    parser.add_argument("--period", type=float, required=True, help="the stated clock period in ps")
    parser.add_argument("--exception", action="append", default=[],
                        help="a constraint command the layout may carry, as the constraint writer gives it")
    parser.add_argument("--out", type=Path)
    args = parser.parse_args()

    rows = []
    failures = []
    for unit in args.unit:
        exceptions = {" ".join(command.split()) for command in args.exception}
        row, unit_failures = unit_summary(args.build, unit, args.period, exceptions)
        rows.append(row)
        failures += unit_failures
    lines = ["Times in ps, areas in um2; timing after routing and extraction"] + format_rows(rows)

    for run in args.gate_run:
        status, seconds = read_status(args.build / "pnr" / "gate", run)
        lines.append(f"gate-level {run}: {status}" + (f" in {seconds} s" if seconds is not None else ""))
        if status != "PASS":
            failures.append(f"gate-level {run}: {status}")

    for failure in failures:
        lines.append(f"failed: {failure}")
    passed = not failures and (rows or args.gate_run)
    lines.append(f"{'PASS' if passed else 'FAIL'} pnr: {len(rows)} units, {len(failures)} failures")
    text = "\n".join(lines) + "\n"
    if args.out:
        args.out.write_text(text)
    print(text, end="")
    return 0 if passed else 1


if __name__ == "__main__":
    sys.exit(main())
