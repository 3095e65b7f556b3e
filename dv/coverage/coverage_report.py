#!/usr/bin/env python3
"""Line, branch and cover point report from merged Verilator coverage data."""

import argparse
import re
import sys
from collections import defaultdict
from pathlib import Path

ARMS = {"if", "else", "elsif", "case", "cond_then", "cond_else"}
SKIPPED = ("rtl/models/", "rtl/checkers/")
UNCOVERED_SHOWN = 40


def parse_data(path):
    points = defaultdict(int)
    covers = defaultdict(int)
    for text in Path(path).read_text().splitlines():
        match = re.match(r"C '(.*)' (\d+)$", text)
        if not match:
            continue
        fields = {}
        for item in match.group(1).split("\x01"):
            if "\x02" in item:
                key, value = item.split("\x02", 1)
                fields[key] = value
        count = int(match.group(2))
        kind = fields.get("t", "")
        if kind == "user":
            covers[(fields.get("h", ""), fields.get("o", ""))] += count
        elif kind in ("line", "branch"):
            # Merge the instances of a module: a point is its source place
            key = (fields["f"], int(fields["l"]), fields.get("n", ""), fields.get("o", ""),
                   fields.get("S", ""))
            points[key] += count
    return points, covers


def source_lines(line, spans):
    lines = {line}
    for span in filter(None, spans.split(",")):
        first, _, last = span.partition("-")
        lines.update(range(int(first), int(last or first) + 1))
    return lines


def read_exclusions(path):
    exclusions = []
    errors = []
    for number, text in enumerate(Path(path).read_text().splitlines(), 1):
        text = text.strip()
        if not text or text.startswith("#"):
            continue
        match = re.match(r'(\S+):(\d+)\s+(\S+)\s+"([^"]+)"\s+(\S.*)$', text)
        if not match:
            errors.append(f"{path}:{number}: expected FILE:LINE ARM \"SOURCE TEXT\" REASON")
            continue
        exclusions.append({
            "file": match.group(1),
            "line": int(match.group(2)),
            "arm": match.group(3),
            "text": match.group(4),
            "reason": match.group(5),
            "where": f"{path}:{number}",
            "used": False,
        })
    return exclusions, errors


def plan_cover_points(path, chapter=None):
    # Every section of the plan titled Cover points, whatever its level
    text = Path(path).read_text()
    if chapter:
        # Keep the chapter alone, up to the next heading of its own level
        match = re.search(rf"\n{re.escape(chapter)}\n([-=~])\1{{2,}}\n", text)
        if not match:
            return []
        text = text[match.start():]
        following = re.search(rf"\n\S[^\n]*\n{re.escape(match.group(1))}{{3,}}\n", text[match.end() - match.start():])
        if following:
            text = text[:match.end() - match.start() + following.start()]
    names = []
    for start in [match.start() for match in re.finditer(r"\nCover points\n[-=~]{3,}\n", text)]:
        section = text[start:]
        following = re.search(r"\n\S[^\n]*\n[-=~]{3,}\n", section[len("\nCover points\n---"):])
        if following:
            section = section[:len("\nCover points\n---") + following.start()]
        for name in re.findall(r"``(cover_\w+)``", section):
            if name not in names:
                names.append(name)
    return names


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--data", required=True)
    parser.add_argument("--exclusions", required=True)
    parser.add_argument("--plan", required=True)
    parser.add_argument("--minimum", type=float, required=True)
    parser.add_argument("--uncovered", required=True)
    parser.add_argument("--result", action="append", default=[])
    parser.add_argument("--part", action="append", default=[],
                        help="NAME=PREFIX, files counted on their own as well as in the total")
    parser.add_argument("--only", help="check one part alone: its files, exclusions and cover points")
    parser.add_argument("--chapter", help="title of the plan chapter that holds the part's cover points")
    options = parser.parse_args()
    failures = []

    # Check the runs
    passed = 0
    for result in options.result:
        word = Path(result).read_text().strip() if Path(result).is_file() else "missing"
        if word == "PASS":
            passed += 1
        else:
            failures.append(f"run {Path(result).parent} did not pass ({word})")
    print(f"coverage: {passed} of {len(options.result)} runs passed")

    # Read the merged data and the exclusions
    print(f"coverage: reading {options.data}")
    points, covers = parse_data(options.data)
    exclusions, errors = read_exclusions(options.exclusions)
    failures.extend(errors)
    parts = [part.split("=", 1) for part in options.part]
    scope = ""
    if options.only:
        scope = dict(parts).get(options.only)
        if scope is None or not options.chapter:
            failures.append(f"part {options.only} needs --part {options.only}=PREFIX and --chapter")
            scope = "rtl/"
        print(f"coverage: checking part {options.only} alone ({scope}*), other files and their "
              f"exclusions and cover points are not checked in this run")
        exclusions = [exclusion for exclusion in exclusions if exclusion["file"].startswith(scope)]
    sources = {}

    def source(file, line):
        if file not in sources:
            sources[file] = Path(file).read_text().splitlines() if Path(file).is_file() else []
        text = sources[file]
        return text[line - 1].strip() if 0 < line <= len(text) else ""

    for exclusion in exclusions:
        if exclusion["text"] not in source(exclusion["file"], exclusion["line"]):
            failures.append(f"{exclusion['where']}: {exclusion['file']}:{exclusion['line']} no longer "
                            f"reads \"{exclusion['text']}\"")

    # Sort the points into lines and branch arms per file
    line_counts = defaultdict(lambda: defaultdict(int))
    line_kept = defaultdict(set)
    line_excluded = defaultdict(set)
    arms = defaultdict(list)
    for (file, line, column, arm, spans), count in sorted(points.items()):
        if not file.startswith("rtl/") or file.startswith(SKIPPED) or not file.startswith(scope):
            continue
        excluded = None
        for exclusion in exclusions:
            if (exclusion["file"], exclusion["line"], exclusion["arm"]) == (file, line, arm):
                excluded = exclusion
        covered_lines = source_lines(line, spans)
        if excluded:
            excluded["used"] = True
            if count:
                failures.append(f"{excluded['where']}: excluded {file}:{line} {arm} was executed "
                                f"{count} times")
            line_excluded[file].update(covered_lines)
            continue
        for covered in covered_lines:
            line_counts[file][covered] = max(line_counts[file][covered], count)
            line_kept[file].add(covered)
        if arm in ARMS:
            arms[file].append((line, column, arm, count))

    for exclusion in exclusions:
        if not exclusion["used"]:
            failures.append(f"{exclusion['where']}: no coverage point at {exclusion['file']}:"
                            f"{exclusion['line']} {exclusion['arm']}")

    # Report per file and in total
    uncovered = []
    rows = []
    for file in sorted(set(line_counts) | set(arms)):
        lines = line_counts[file]
        lines_hit = sum(1 for count in lines.values() if count)
        arms_hit = sum(1 for _, _, _, count in arms[file] if count)
        excluded_lines = len(line_excluded[file] - line_kept[file])
        rows.append((file, lines_hit, len(lines), arms_hit, len(arms[file]), excluded_lines))
        missed_lines = sorted(line for line, count in lines.items() if not count)
        for line in missed_lines:
            uncovered.append(f"{file}:{line} line: {source(file, line)}")
        for line, column, arm, count in arms[file]:
            if not count:
                uncovered.append(f"{file}:{line}:{column} {arm}: {source(file, line)}")

    print(f"coverage: {'file':34} {'lines':>16} {'branches':>16} {'excluded lines':>15}")
    for file, lines_hit, lines, arms_hit, arm_total, excluded_lines in rows:
        print(f"coverage: {file:34} {lines_hit:5}/{lines:<5} {percent(lines_hit, lines):5.1f}% "
              f"{arms_hit:5}/{arm_total:<5} {percent(arms_hit, arm_total):5.1f}% {excluded_lines:15}")
    # Give each part on its own, then the total
    for name, prefix in (parts if not options.only else []) + [(options.only or "total", "")]:
        chosen = [row for row in rows if row[0].startswith(prefix)]
        lines_hit, lines, arms_hit, arm_total = (sum(row[index] for row in chosen) for index in range(1, 5))
        line_percent = percent(lines_hit, lines)
        arm_percent = percent(arms_hit, arm_total)
        print(f"coverage: {name:34} {lines_hit:5}/{lines:<5} {line_percent:5.1f}% "
              f"{arms_hit:5}/{arm_total:<5} {arm_percent:5.1f}% {sum(row[5] for row in chosen):15}")
        if lines == 0:
            failures.append(f"no {name} lines in the coverage data")
        if line_percent < options.minimum:
            failures.append(f"{name} line coverage {line_percent:.1f}% is below {options.minimum:g}%")
        if arm_percent < options.minimum:
            failures.append(f"{name} branch coverage {arm_percent:.1f}% is below {options.minimum:g}%")
    print(f"coverage: {len(exclusions)} exclusions from {options.exclusions}")
    Path(options.uncovered).write_text("".join(f"{entry}\n" for entry in uncovered))
    print(f"coverage: {len(uncovered)} uncovered lines and branches listed in {options.uncovered}")
    for entry in uncovered[:UNCOVERED_SHOWN]:
        print(f"coverage: not covered {entry}")

    # Count the cover points of the test plan
    names = plan_cover_points(options.plan, options.chapter if options.only else None)
    if not names:
        failures.append(f"no cover points found in {options.plan}")
    for name in names:
        found = sorted((where, count) for (where, point), count in covers.items() if point == name)
        if not found:
            failures.append(f"cover point {name} is not in the coverage data")
        for where, count in found:
            print(f"coverage: cover {where:48} {count}")
            if count == 0:
                failures.append(f"cover point {where} was never reached")
    for (where, point), count in sorted(covers.items()):
        if point not in names:
            print(f"coverage: cover {where:48} {count} (not in the test plan)")

    for failure in failures:
        print(f"ERROR coverage: {failure}")
    if failures:
        print("FAIL coverage")
        return 1
    print("PASS coverage")
    return 0


if __name__ == "__main__":
    sys.exit(main())
