#!/usr/bin/env python3
"""Merge the Verilator coverage of a test run and check it against the targets."""
import argparse
import csv
import re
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


def parse_data(path):
    """Points of a coverage.dat file as (attributes, count)."""
    points = []
    for text in Path(path).read_text().splitlines():
        if text.startswith("#") or not text.strip():
            continue
        match = re.fullmatch(r"C '(.*)' (\d+)", text)
        if not match:
            raise SystemExit(f"{path}: unparsed line: {text[:120]}")
        attributes = {}
        for field in match.group(1).split("\x01"):
            if field:
                item, _, value = field.partition("\x02")
                attributes[item] = value
        points.append((attributes, int(match.group(2))))
    return points


def line_span(attributes):
    """First and last source line of a point (its S attribute, else its own line)."""
    span = attributes.get("S", "")
    match = re.fullmatch(r"(\d+)(?:-(\d+))?", span)
    if not match:
        line = int(attributes["l"])
        return line, line
    return int(match.group(1)), int(match.group(2) or match.group(1))


def units_of(rtl):
    """Unit of each RTL file: the first file list that names it, the top list last."""
    lists = sorted(rtl.glob("*.f"), key=lambda path: (path.stem == "mcf_top", path.stem))
    unit = {}
    for listing in lists:
        for text in listing.read_text().splitlines():
            text = text.split("//")[0].strip()
            if text and not text.startswith(("+", "-")):
                unit.setdefault(Path(text).name, listing.stem)
    return unit


def cover_statements(checker_dir):
    """(file, line) of every cover property in the bound checkers."""
    statements = []
    for path in sorted(Path(checker_dir).glob("*.sv")):
        for number, text in enumerate(path.read_text().splitlines(), 1):
            if re.search(r"\bcover\s+property\b", text.split("//")[0]):
                statements.append((path.name, number))
    return statements


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("build", help="build folder whose coverage.dat files are merged")
    parser.add_argument("--rtl", default=str(ROOT / "rtl"))
    parser.add_argument("--checkers", default=str(ROOT / "dv" / "checkers"))
    parser.add_argument("--exclusions", default=str(ROOT / "dv" / "coverage" / "exclusions.csv"))
    parser.add_argument("--line-target", type=float, default=90.0)
    parser.add_argument("--branch-target", type=float, default=90.0)
    parser.add_argument("--uncovered", help="file to which the uncovered lines are written")
    args = parser.parse_args()
    build = Path(args.build)
    rtl = Path(args.rtl).resolve()
    failed = []

    # Every cocotb run of the build must have left its coverage data
    runs = sorted(path.parent for path in build.rglob("results.xml"))
    missing_runs = [run for run in runs if not (run / "coverage.dat").exists()]
    for run in missing_runs:
        failed.append(f"no coverage.dat from the run in {run.relative_to(build)}")
    data = sorted(build.rglob("coverage.dat"))
    if not data:
        print(f"FAIL: no coverage.dat under {build}")
        return 1

    merged = build / "merged.dat"
    subprocess.run(["verilator_coverage", "--write", str(merged)] + [str(p) for p in data],
                   check=True)
    exclusions = load_exclusions(args.exclusions)

    # Merge over instances and runs: a line or branch is hit when any instance hit it
    lines = defaultdict(dict)
    branches = defaultdict(dict)
    covers = {}
    for attributes, count in parse_data(merged):
        source = Path(attributes["f"]).resolve()
        kind = attributes.get("page", "").split("/")[0]
        if kind == "v_user":
            key = (source.name, int(attributes["l"]))
            name = attributes.get("o") or attributes["h"].rsplit(".", 1)[-1]
            previous = covers.get(key, (name, 0))
            covers[key] = (name, previous[1] + count)
            continue
        if source.parent != rtl:
            continue
        if kind == "v_line":
            first, last = line_span(attributes)
            for number in range(first, last + 1):
                lines[source.name][number] = max(lines[source.name].get(number, 0), count)
        elif kind == "v_branch":
            key = (int(attributes["l"]), attributes.get("n", ""), attributes.get("o", ""))
            branches[source.name][key] = branches[source.name].get(key, 0) + count
        else:
            failed.append(f"coverage point of unknown kind {kind!r} in {source.name}")

    # Per-file and per-unit line and branch figures
    unit_of = units_of(rtl)
    listed = set(unit_of)
    unit_totals = defaultdict(lambda: [0, 0, 0, 0])
    uncovered = defaultdict(list)
    rows = []
    for name in sorted(set(lines) | set(branches)):
        line_hits = {number: count for number, count in lines[name].items()
                     if not excluded(exclusions, name, number)}
        branch_hits = {key: count for key, count in branches[name].items()
                       if not excluded(exclusions, name, key[0])}
        figures = [sum(1 for c in line_hits.values() if c), len(line_hits),
                   sum(1 for c in branch_hits.values() if c), len(branch_hits)]
        unit = unit_of.get(name, "other")
        unit_totals[unit] = [a + b for a, b in zip(unit_totals[unit], figures)]
        rows.append((unit, name, figures))
        uncovered[name] = sorted(set(number for number, count in line_hits.items() if not count)
                                 | set(key[0] for key, count in branch_hits.items() if not count))

    def percent(hit, total):
        return 100.0 * hit / total if total else 100.0

    print(f"{'unit':12} {'file':34} {'lines':>17} {'branches':>17}")
    for unit, name, (line_hit, line_all, branch_hit, branch_all) in sorted(rows):
        print(f"{unit:12} {name:34} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    print()
    totals = [0, 0, 0, 0]
    for unit in sorted(unit_totals):
        line_hit, line_all, branch_hit, branch_all = unit_totals[unit]
        totals = [a + b for a, b in zip(totals, unit_totals[unit])]
        print(f"{'unit ' + unit:47} {line_hit:5}/{line_all:<5} {percent(line_hit, line_all):5.1f}%"
              f" {branch_hit:5}/{branch_all:<5} {percent(branch_hit, branch_all):5.1f}%")
    line_percent = percent(totals[0], totals[1])
    branch_percent = percent(totals[2], totals[3])
    print(f"{'total':47} {totals[0]:5}/{totals[1]:<5} {line_percent:5.1f}%"
          f" {totals[2]:5}/{totals[3]:<5} {branch_percent:5.1f}%")

    # An RTL file of the file lists that no instrumented model read has no data. A file
    # that was read but holds no procedural code (wiring only) has no points at all.
    built = set()
    for listing in build.glob("models/*/*__verFiles.dat"):
        for match in re.finditer(r'^S .*"([^"]+)"$', listing.read_text(), re.MULTILINE):
            if rtl in Path(match.group(1)).resolve().parents:
                built.add(Path(match.group(1)).name)
    for name in sorted(listed):
        if name.endswith(".v") and name not in built:
            failed.append(f"no coverage data for {name}: no instrumented model read it")
        elif name.endswith(".v") and name not in lines and name not in branches:
            reason = ("excluded whole (exclusions.csv)" if (1, 10**9) in exclusions.get(name, ())
                      else "no coverage points (no procedural code)")
            print(f"{unit_of[name]:12} {name:34} {reason}")

    if args.uncovered:
        with open(args.uncovered, "w") as handle:
            for name in sorted(uncovered):
                if uncovered[name]:
                    handle.write(f"{name}: {group_lines(uncovered[name])}\n")

    # Test plan cover points: every cover property of the checkers, hit at least once
    statements = cover_statements(args.checkers)
    print(f"\ncover points hit: {sum(1 for _, count in covers.values() if count)} of {len(covers)}")
    for (name, number), (label, count) in sorted(covers.items()):
        print(f"  {'hit' if count else 'NOT HIT':7} {count:9}  {label} ({name}:{number})")
    missed = [key for key, (_, count) in covers.items() if not count]
    if missed:
        failed.append(f"{len(missed)} cover points not hit")
    # A label on the line above the cover property may give the point that line
    without_data = [(name, number) for name, number in statements
                    if not any((name, number - above) in covers for above in range(3))]
    for name, number in without_data:
        failed.append(f"cover property at {name}:{number} has no coverage data")

    if totals[1] == 0:
        failed.append("no RTL line coverage found")
    if line_percent < args.line_target:
        failed.append(f"line coverage {line_percent:.1f}% under {args.line_target}%")
    if branch_percent < args.branch_target:
        failed.append(f"branch coverage {branch_percent:.1f}% under {args.branch_target}%")
    for reason in failed:
        print(f"FAIL: {reason}")
    return 1 if failed else 0


def group_lines(numbers):
    """Line numbers as ranges: 3-7, 12, 15-16."""
    groups = []
    for number in numbers:
        if groups and number == groups[-1][1] + 1:
            groups[-1][1] = number
        else:
            groups.append([number, number])
    return ", ".join(f"{first}-{last}" if first != last else f"{first}" for first, last in groups)


if __name__ == "__main__":
    sys.exit(main())
