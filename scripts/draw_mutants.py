#!/usr/bin/env python3
"""Draw one-line RTL faults for the mutant table (deliberate test bugs).

Lines are drawn once with shuf from a fixed random source, half from control
logic and half from datapath logic, and each drawn line gets the first
operator of a fixed list, starting at a rotating position, that changes it.
Later draws only append rows: rows already in the table are kept as they are.
"""
import argparse
import csv
import re
import subprocess
import sys
from pathlib import Path

from run_mutants import find_line

CONTROL_WORDS = re.compile(
    r"\b(if|case)\b|valid|ready|state|count|pointer|full|empty|grant|own|"
    r"credit|enable|first|last|pending|busy|drain|commit|apply"
)
SKIP_FILES = {"mcf_defs.vh", "mcf_top.v", "mcf_fft.v"}

# Fixed operator list: (name, pattern, replacement)
OPERATORS = [
    ("negate-condition", re.compile(r"\bif \((.*)\)"), r"if (!(\1))"),
    ("equal-to-unequal", re.compile(r"(?<![=!<>])==(?!=)"), "!="),
    ("unequal-to-equal", re.compile(r"!=(?!=)"), "=="),
    ("and-to-or", re.compile(r"&&"), "||"),
    ("or-to-and", re.compile(r"\|\|"), "&&"),
    ("less-to-less-equal", re.compile(r"(?<![<=])<(?![<=])"), "<="),
    ("greater-equal-to-greater", re.compile(r">=(?!=)"), ">"),
    ("plus-to-minus", re.compile(r"(?<=\S) \+ (?=\S)"), " - "),
    ("minus-to-plus", re.compile(r"(?<=\S) - (?=\S)"), " + "),
    ("one-to-zero", re.compile(r"1'b1"), "1'b0"),
    ("zero-to-one", re.compile(r"1'b0"), "1'b1"),
    ("invert-bit", re.compile(r"(?<![~!])~(?=[\w(])"), ""),
]


def candidate_lines(rtl_dir):
    """Return (path, line number, text) of every line an operator can change."""
    rows = []
    for path in sorted(Path(rtl_dir).glob("*.v")):
        if path.name in SKIP_FILES:
            continue
        first = path.read_text(encoding="utf-8").splitlines()[:1]
        if first and "generated" in first[0].lower():
            continue
        for number, text in enumerate(path.read_text(encoding="utf-8").splitlines(), 1):
            code = text.split("//")[0]
            if not code.strip() or code.strip().startswith(("input", "output", "parameter", "localparam", "`")):
                continue
            if any(op[1].search(code) for op in OPERATORS):
                rows.append((str(path), number, text))
    return rows


def shuf(lines, count, seed):
    """Draw count lines with coreutils shuf and a fixed random source."""
    source = Path("build/mutants/random_source")
    source.parent.mkdir(parents=True, exist_ok=True)
    source.write_bytes((seed * 1000003).to_bytes(8, "little") * 4096)
    result = subprocess.run(
        ["shuf", "-n", str(count), "--random-source", str(source)],
        input="\n".join(lines) + "\n", capture_output=True, text=True, check=True)
    return result.stdout.splitlines()


def mutate(text, start):
    code, sep, comment = text.partition("//")
    for offset in range(len(OPERATORS)):
        name, pattern, replacement = OPERATORS[(start + offset) % len(OPERATORS)]
        if pattern.search(code):
            return name, pattern.sub(replacement, code, count=1) + sep + comment
    return None, None


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--rtl", default="rtl")
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--count", type=int, default=30)
    parser.add_argument("--seed", type=int, default=1)
    parser.add_argument("--units", nargs="*", help="file name prefixes to draw from")
    args = parser.parse_args()

    table = Path(args.table)
    existing = list(csv.DictReader(table.open())) if table.exists() else []
    # A row takes the line that the run would mutate, which may have moved since its draw
    taken = set()
    for row in existing:
        path = Path(row["file"])
        if path.is_file():
            index = find_line(path.read_text(encoding="utf-8").splitlines(), row)
            if index is not None:
                taken.add((row["file"], str(index + 1)))
    rows = [row for row in candidate_lines(args.rtl)
            if (row[0], str(row[1])) not in taken
            and (not args.units or any(Path(row[0]).name.startswith(u) for u in args.units))]
    keys = [f"{path}:{number}" for path, number, _ in rows]
    control = [k for k, row in zip(keys, rows) if CONTROL_WORDS.search(row[2].split("//")[0])]
    data = [k for k, row in zip(keys, rows) if not CONTROL_WORDS.search(row[2].split("//")[0])]
    half = args.count // 2
    chosen = shuf(control, half, args.seed) + shuf(data, args.count - half, args.seed + 1)
    lookup = {k: row for k, row in zip(keys, rows)}
    fields = ["id", "file", "line", "kind", "operator", "old", "new", "test"]
    with table.open("w", newline="") as handle:
        writer = csv.DictWriter(handle, fieldnames=fields)
        writer.writeheader()
        for row in existing:
            writer.writerow(row)
        # Numbers continue after the highest one, because rows whose line is gone leave the table
        next_id = max((int(row["id"][1:]) for row in existing), default=0) + 1
        for index, key in enumerate(chosen):
            path, number, text = lookup[key]
            name, new = mutate(text, index)
            kind = "control" if key in control else "data"
            writer.writerow({"id": f"M{next_id:02d}", "file": path, "line": number, "kind": kind,
                             "operator": name, "old": text.strip(), "new": new.strip(), "test": ""})
            next_id += 1
    return 0


if __name__ == "__main__":
    sys.exit(main())
