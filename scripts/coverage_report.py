#!/usr/bin/env python3
"""Merge the Verilator coverage of a test run and check it against the targets."""
import argparse
import csv
import subprocess
import sys
from collections import defaultdict
from pathlib import Path

ROOT = Path(__file__).resolve().parents[1]


def load_exclusions(path):
    """Rows of file, first line, last line and reason; a reason is required."""
    exclusions = defaultdict(list)
    with open(path, newline="") as handle:
        for row in csv.DictReader(line for line in handle if not line.startswith("#")):
            if not row["reason"].strip():
                raise SystemExit(f"exclusion without a reason: {row}")
            first = int(row["first"]) if row["first"] else 1
            last = int(row["last"]) if row["last"] else 10**9
            exclusions[row["file"]].append((first, last))
    return exclusions


def excluded(exclusions, name, line):
    return any(first <= line <= last for first, last in exclusions.get(name, ()))


def parse_info(path):
    """Per source file: {line: count} for lines, [(line, count)] for branches."""
    lines = defaultdict(dict)
    branches = defaultdict(list)
    source = None
    for text in Path(path).read_text().splitlines():
        if text.startswith("SF:"):
            source = Path(text[3:]).resolve()
        elif text.startswith("DA:"):
            number, count = text[3:].split(",")[:2]
            lines[source][int(number)] = max(lines[source].get(int(number), 0), int(count))
        elif text.startswith("BRDA:"):
            fields = text[5:].split(",")
            count = 0 if fields[3] == "-" else int(fields[3])
            branches[source].append((int(fields[0]), fields[2], count))
        elif text.startswith("end_of_record"):
            source = None
    return lines, branches


def cover_points(checker_dir):
    """(file, line) of every cover property in the bound checkers."""
    points = []
    for path in sorted(Path(checker_dir).glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if "cover property" in text.split("//")[0]:
                points.append((path.resolve(), number))
    return points


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="build folder whose coverage.dat files are merged")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"))
    parser.add_argument("--checkers", default=str(ROOT / "dv" / "checkers"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.csv"))
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    args = parser.parse_args()

    data = sorted(Path(args.build).rglob("coverage.dat"))
    if not data:
        print(f"no coverage.dat under {args.build}")
        return 1
    merged = Path(args.build) / "merged.info"
    subprocess.run(["verilator_coverage", "--write-info", str(merged)] + [str(p) for p in data],
                   check=True)
    lines, branches = parse_info(merged)
    exclusions = load_exclusions(args.exclusions)
    rtl = Path(args.rtl).resolve()

    # Per-file line and branch figures
    rows = []
    totals = [0, 0, 0, 0]
    for source in sorted(lines):
        if source.parent != rtl:
            continue
        name = source.name
        line_hits = [count for number, count in lines[source].items()
                     if not excluded(exclusions, name, number)]
        branch_hits = [count for number, _, count in branches[source]
                       if not excluded(exclusions, name, number)]
        covered = [sum(1 for c in line_hits if c), len(line_hits),
                   sum(1 for c in branch_hits if c), len(branch_hits)]
        totals = [a + b for a, b in zip(totals, covered)]
        rows.append((name, covered))

    print(f"{'file':34} {'lines':>13} {'branches':>13}")
    for name, (line_hit, line_all, branch_hit, branch_all) in rows:
        print(f"{name:34} {line_hit:5}/{line_all:<5}  {branch_hit:5}/{branch_all:<5}")
    line_percent = 100.0 * totals[0] / max(totals[1], 1)
    branch_percent = 100.0 * totals[2] / max(totals[3], 1)
    print(f"{'total':34} {line_percent:12.1f}% {branch_percent:12.1f}%")

    # Test plan cover points
    missed = []
    points = cover_points(args.checkers)
    for path, number in points:
        count = lines.get(path, {}).get(number)
        if not count:
            missed.append(f"{path.name}:{number}")
    print(f"cover points hit: {len(points) - len(missed)} of {len(points)}")
    for point in missed:
        print(f"  not hit: {point}")

    failed = []
    if totals[1] == 0:
        failed.append("no RTL line coverage found")
    if line_percent < args.line_target:
        failed.append(f"line coverage {line_percent:.1f}% under {args.line_target}%")
    if branch_percent < args.branch_target:
        failed.append(f"branch coverage {branch_percent:.1f}% under {args.branch_target}%")
    if missed:
        failed.append(f"{len(missed)} cover points not hit")
    for reason in failed:
        print(f"FAIL: {reason}")
    return 1 if failed else 0


if __name__ == "__main__":
    sys.exit(main())
