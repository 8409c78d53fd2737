#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test.

A mutant is killed when its test fails. A build error, a mismatch of the old
text or a wall-clock time-out is reported as such and never counts as a kill.
Rows without a test have not joined the run yet and are listed as waiting.
"""
import argparse
import csv
import os
import shutil
import subprocess
import sys
from pathlib import Path


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=1200)
    parser.add_argument("--only", nargs="*")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table)))
    waived = {}
    waiver_file = Path(args.table).with_name("waivers.csv")
    if waiver_file.exists():
        waived = {row["id"]: row["reason"] for row in csv.DictReader(waiver_file.open())}
    killed = survived = errors = waiting = gone = 0
    for row in rows:
        if args.only and row["id"] not in args.only:
            continue
        if not row["test"]:
            print(f"{row['id']}: waiting, its unit's tests have not joined the run")
            waiting += 1
            continue
        copy = Path(args.work) / row["id"]
        shutil.rmtree(copy, ignore_errors=True)
        shutil.copytree("rtl", copy / "rtl")
        target = copy / row["file"]
        lines = target.read_text(encoding="utf-8").splitlines(keepends=True)
        index = int(row["line"]) - 1
        if index >= len(lines) or lines[index].strip() != row["old"]:
            # The line may have moved with edits above it; it is gone only if the text is not unique
            matches = [number for number, text in enumerate(lines) if text.strip() == row["old"]]
            if len(matches) != 1:
                print(f"{row['id']}: line gone from {row['file']}, the row leaves the table")
                gone += 1
                continue
            index = matches[0]
        indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
        lines[index] = indent + row["new"] + "\n"
        target.write_text("".join(lines), encoding="utf-8")
        environment = dict(os.environ, MCF_RTL_DIR=str((copy / "rtl").resolve()),
                           MCF_BUILD_TAG=f"mutant_{row['id']}")
        command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", row["test"]]
        try:
            result = subprocess.run(command, env=environment, capture_output=True, text=True,
                                    timeout=args.timeout)
        except subprocess.TimeoutExpired:
            print(f"{row['id']}: error, wall-clock time-out (not a kill)")
            errors += 1
            continue
        log = result.stdout + result.stderr
        (copy / "test.log").write_text(log, encoding="utf-8")
        if result.returncode == 0:
            note = f" (waived: {waived[row['id']]})" if row["id"] in waived else ""
            print(f"{row['id']}: survived{note}")
            survived += 0 if row["id"] in waived else 1
        elif "Build failed" in log or "%Error" in log and "Exiting due to" in log:
            print(f"{row['id']}: error, the mutant did not build (not a kill)")
            errors += 1
        else:
            print(f"{row['id']}: killed by {row['test']}")
            killed += 1
    print(f"mutants: {killed} killed, {survived} survived, {errors} errors, {waiting} waiting, {gone} gone")
    return 1 if survived or errors else 0


if __name__ == "__main__":
    sys.exit(main())
