#!/usr/bin/env python3
"""Merge the Verilator coverage of every test run under build/ and check it against the targets."""

import argparse
import re
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parent.parent
BUILD = ROOT / "build"
OUT = BUILD / "coverage"
EXCLUSIONS = ROOT / "dv/cover/exclusions.txt"
TARGET = 90.0


def fail(message):
    print(f"coverage: error: {message}", file=sys.stderr)
    sys.exit(1)


def data_files():
    files = [path for path in BUILD.rglob("coverage*.dat") if OUT not in path.parents and "mutants" not in path.parts]
    if not files:
        fail("no coverage data under build/, run make test first")
    return sorted(files)


def relative(source):
    try:
        return Path(source).resolve().relative_to(ROOT).as_posix()
    except ValueError:
        return None


def read_exclusions():
    """Lines as (file, first, last, reason), cover points as (name pattern, reason), and
    cover points that no test reaches yet as (name, reason)."""
    ranges = []
    points = []
    unreached = []
    for number, line in enumerate(EXCLUSIONS.read_text().splitlines(), 1):
        line = line.strip()
        if not line or line.startswith("#"):
            continue
        words = line.split(None, 2)
        if len(words) < 3:
            fail(f"{EXCLUSIONS.name}:{number}: an exclusion needs a target and a reason")
        if words[0] == "cover":
            points.append([words[1], words[2], 0])
            continue
        if words[0] == "unreached":
            unreached.append([words[1], words[2], 0])
            continue
        match = re.fullmatch(r"(\d+)(?:-(\d+))?", words[1])
        if not match:
            fail(f"{EXCLUSIONS.name}:{number}: cannot parse line range {words[1]!r}")
        first = int(match.group(1))
        last = int(match.group(2) or first)
        ranges.append([words[0], first, last, words[2], 0])
    return ranges, points, unreached


def excluded(ranges, source, line):
    for entry in ranges:
        if entry[0] == source and entry[1] <= line <= entry[2]:
            entry[4] += 1
            return True
    return False


def parse_info(path, ranges):
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    source = None
    for number, text in enumerate(path.read_text().splitlines(), 1):
        if text.startswith("SF:"):
            source = relative(text[3:])
        elif text.startswith("DA:"):
            line, count = text[3:].split(",")[:2]
            if source and source.startswith("rtl/") and not excluded(ranges, source, int(line)):
                lines[source][int(line)] = lines[source].get(int(line), 0) + int(count)
        elif text.startswith("BRDA:"):
            line, block, branch, count = text[5:].split(",")
            if source and source.startswith("rtl/") and not excluded(ranges, source, int(line)):
                key = (int(line), block, branch)
                hits = 0 if count == "-" else int(count)
                branches[source][key] = branches[source].get(key, 0) + hits
        elif text in ("TN:verilator_coverage", "end_of_record") or text.startswith(("LF:", "LH:", "BRF:", "BRH:", "FN", "TN:")):
            continue
        else:
            fail(f"{path.name}:{number}: cannot parse {text!r}")
    return lines, branches


def parse_points(path):
    """User cover points of the merged data, by their labels."""
    points = {}
    for number, text in enumerate(path.read_text(errors="replace").splitlines(), 1):
        if not text.startswith("C "):
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            fail(f"{path.name}:{number}: cannot parse a coverage point")
        fields = {}
        keys = match.group(1).split("\x01")
        for field in keys:
            if "\x02" in field:
                key, value = field.split("\x02", 1)
                fields[key] = value
        if not fields.get("page", "").startswith("v_user"):
            continue
        name = fields.get("o", "")
        points[name] = points.get(name, 0) + int(match.group(2))
    return points


def percent(hit, total):
    return 100.0 * hit / total if total else 100.0


def main():
    parser = argparse.ArgumentParser(description=__doc__)
    parser.add_argument("--files", action="store_true", help="list every file's figures")
    arguments = parser.parse_args()

    ranges, point_exclusions, unreached = read_exclusions()
    inputs = [str(path) for path in data_files()]
    OUT.mkdir(parents=True, exist_ok=True)
    info = OUT / "merged.info"
    merged = OUT / "merged.dat"
    for option, target in (("--write-info", info), ("--write", merged)):
        subprocess.run(["verilator_coverage", option, str(target), *inputs], check=True, stdout=subprocess.DEVNULL)

    lines, branches = parse_info(info, ranges)
    if not lines:
        fail("no RTL line in the merged coverage")
    stale = [entry for entry in ranges if entry[4] == 0]
    for entry in stale:
        print(f"coverage: exclusion {entry[0]} {entry[1]}-{entry[2]} matches no coverage point", file=sys.stderr)

    report = ["file                                         lines            branches"]
    totals = [0, 0, 0, 0]
    for source in sorted(set(lines) | set(branches)):
        line_hit = sum(1 for count in lines[source].values() if count)
        branch_hit = sum(1 for count in branches[source].values() if count)
        figures = (line_hit, len(lines[source]), branch_hit, len(branches[source]))
        totals = [a + b for a, b in zip(totals, figures)]
        report.append(f"{source:44} {figures[0]:5}/{figures[1]:<5} {percent(*figures[:2]):5.1f}%"
                      f"  {figures[2]:5}/{figures[3]:<5} {percent(*figures[2:]):5.1f}%")
    line_percent = percent(*totals[:2])
    branch_percent = percent(*totals[2:])
    report.append(f"{'total':44} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}%"
                  f"  {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    points = parse_points(merged)
    if not points:
        fail("no cover point in the merged coverage (is dv/cover bound into the top-level builds?)")
    missed = []
    known_missed = []
    stale_known = []
    report.append("")
    report.append("cover point                                                     hits")
    for name in sorted(points):
        reason = None
        for entry in point_exclusions:
            if re.fullmatch(entry[0], name):
                entry[2] += 1
                reason = entry[1]
        known = next((entry for entry in unreached if entry[0] == name), None)
        if known:
            known[2] += 1
        if reason:
            mark = f"excluded: {reason}"
        elif points[name]:
            mark = ""
        elif known:
            mark = f"MISSED, a known issue: {known[1]}"
            known_missed.append(name)
        else:
            mark = "MISSED"
            missed.append(name)
        report.append(f"{name:62} {points[name]:8}  {mark}")
        if known and points[name]:
            print(f"coverage: {name} is listed as unreached but was hit; take it off the list", file=sys.stderr)
            stale_known.append(name)
    stale_points = [entry for entry in point_exclusions if entry[2] == 0]
    for entry in stale_points:
        print(f"coverage: exclusion of cover point {entry[0]} matches none", file=sys.stderr)

    (OUT / "report.txt").write_text("\n".join(report) + "\n")
    shown = report if arguments.files else report[-len(points) - 3:]
    print("\n".join(shown))
    print(f"coverage: {len(inputs)} runs merged, lines {line_percent:.2f}%, branches {branch_percent:.2f}%, "
          f"cover points {len(points) - len(missed) - len(known_missed)} of {len(points)} hit or excluded "
          f"(target {TARGET:.0f}%)")
    print(f"coverage: full report in {OUT.relative_to(ROOT) / 'report.txt'}")

    problems = []
    if line_percent < TARGET:
        problems.append(f"line coverage {line_percent:.2f}% is below {TARGET:.0f}%")
    if branch_percent < TARGET:
        problems.append(f"branch coverage {branch_percent:.2f}% is below {TARGET:.0f}%")
    if known_missed:
        print(f"coverage: {len(known_missed)} cover points missed and listed as known issues: "
              f"{', '.join(known_missed)}")
    if missed:
        problems.append(f"{len(missed)} cover points missed: {', '.join(missed)}")
    unmatched = [entry[0] for entry in unreached if entry[2] == 0]
    if unmatched:
        problems.append(f"unreached entries that name no cover point: {', '.join(unmatched)}")
    if stale_known:
        problems.append("cover points listed as unreached were hit")
    if stale or stale_points:
        problems.append("stale exclusions")
    if problems:
        fail("; ".join(problems))


if __name__ == "__main__":
    main()
