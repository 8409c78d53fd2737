#!/usr/bin/env python3
"""Apply each mutant of the table to a copy of the RTL and run its test.

A mutant is killed when its test fails. A build error or a wall-clock
time-out is reported as such and never counts as a kill. Lines are compared
with runs of spaces and tabs collapsed, so a reformat keeps every row. A row
whose old text is neither at its line nor exactly once elsewhere in its file
is an error and fails the run until the row is brought up to date, or taken
out of the table by hand with the reason in the commit message. Rows
without a test have not joined the run yet and are listed as waiting.
"""
import argparse
import csv
import os
import re
import shutil
import subprocess
import sys
import time
import xml.etree.ElementTree as ElementTree
from concurrent.futures import ThreadPoolExecutor
from pathlib import Path


def collapse(text):
    return re.sub(r"[ \t]+", " ", text).strip()


def find_line(lines, row):
    """Index of the row's old text in lines, or None if it can't be placed.

    The row's own line is taken when it holds the old text. If edits above it moved
    the statement, the text is taken elsewhere only where it occurs exactly once,
    because the nearest of several equal lines (a reset branch, say) need not be the
    statement that was drawn. Otherwise the row's line number must be brought up to
    date by hand.
    """
    old = collapse(row["old"])
    index = int(row["line"]) - 1
    if index < len(lines) and collapse(lines[index]) == old:
        return index
    matches = [number for number, text in enumerate(lines) if collapse(text) == old]
    return matches[0] if len(matches) == 1 else None


def line_found(row):
    path = Path(row["file"])
    if not path.is_file():
        return False
    return find_line(path.read_text(encoding="utf-8").splitlines(), row) is not None


def prepare(row, work):
    """Copy rtl/ and plant the fault; return the copy."""
    copy = Path(work) / row["id"]
    shutil.rmtree(copy, ignore_errors=True)
    shutil.copytree("rtl", copy / "rtl")
    target = copy / row["file"]
    lines = target.read_text(encoding="utf-8").splitlines(keepends=True)
    index = find_line(lines, row)
    indent = lines[index][: len(lines[index]) - len(lines[index].lstrip())]
    lines[index] = indent + row["new"] + "\n"
    target.write_text("".join(lines), encoding="utf-8")
    return copy


def split_test(test):
    """The pytest node of a row's test and the cocotb test it names, or None.

    A third part after "::" names one cocotb test of the node as module.test,
    for example test_unit_registers.py::test_registers[7]::test_mcf_registers.test_event_timing.
    That test then runs alone, and the mutant is killed only if it ran and failed.
    """
    parts = test.split("::")
    if len(parts) > 2:
        return "::".join(parts[:2]), parts[2]
    return test, None


def cocotb_outcomes(folder):
    """Outcome of every cocotb test in the results of a run, by module.test."""
    outcomes = {}
    for results in folder.glob("**/results.xml"):
        for case in ElementTree.parse(results).iter("testcase"):
            failed = case.find("failure") is not None or case.find("error") is not None
            name = f"{case.get('classname')}.{case.get('name')}"
            outcomes[name] = outcomes.get(name, False) or failed
    return outcomes


def run_one(row, work, timeout):
    start = time.monotonic()
    outcome, note = run_mutant(row, work, timeout)
    return outcome, f"{note} ({time.monotonic() - start:.0f} s)"


def run_test(test, rtl, build_tag, timeout):
    """Run a row's test against a copy of rtl/; the finished pytest, or None on a time-out.

    Runs go side by side, so each build compiles on one core. A run stops at its first
    failing cocotb test, which is all a kill needs.
    """
    node, cocotb_test = split_test(test)
    environment = dict(os.environ, MCF_RTL_DIR=str(Path(rtl).resolve()), MCF_BUILD_TAG=build_tag,
                       MCF_BUILD_JOBS="1", MCF_COVERAGE="0", COCOTB_MAX_FAILURES="1")
    environment.pop("COCOTB_TEST_FILTER", None)
    if cocotb_test:
        environment["COCOTB_TEST_FILTER"] = "^" + re.escape(cocotb_test) + "$"
    command = [sys.executable, "-m", "pytest", "-q", "-x", "-p", "no:cacheprovider", node]
    try:
        return subprocess.run(command, env=environment, capture_output=True, text=True,
                              timeout=timeout)
    except subprocess.TimeoutExpired:
        return None


def run_mutant(row, work, timeout):
    copy = prepare(row, work)
    build_tag = os.path.relpath(copy / "sim", "build")
    result = run_test(row["test"], copy / "rtl", build_tag, timeout)
    if result is None:
        return "error", "wall-clock time-out (not a kill)"
    log = result.stdout + result.stderr
    (copy / "test.log").write_text(log, encoding="utf-8")
    if result.returncode == 0:
        if prove_equivalent(row, work, timeout):
            return "equivalent", "test passed, eqy proved the mutant equivalent"
        return "survived", "test passed"
    # The shared runner builds its models into build/<tag>/models/<model>
    build = Path("build") / build_tag
    executables = [path for path in build.glob("models/*/*") if path.is_file()
                   and os.access(path, os.X_OK) and path.suffix == ""
                   and path.read_bytes()[:4] == b"\x7fELF"]
    if not executables:
        return "error", "the mutant did not build (not a kill)"
    cocotb_test = split_test(row["test"])[1]
    if cocotb_test:
        # A filter that matches nothing also fails the node, so that is no kill
        if not cocotb_outcomes(build).get(cocotb_test):
            return "error", f"{cocotb_test} did not run and fail (not a kill)"
    return "killed", f"killed by {row['test']}"


def run_control(test, index, work, timeout):
    """Run a narrowed test alone on the unchanged RTL. A mutant can count as killed by it
    only if it passes there, because alone it starts from reset and not after the tests
    that run before it in its module."""
    folder = Path(work) / "control" / str(index)
    shutil.rmtree(folder, ignore_errors=True)
    build_tag = os.path.relpath(folder / "sim", "build")
    result = run_test(test, "rtl", build_tag, timeout)
    if result is None:
        return False
    folder.mkdir(parents=True, exist_ok=True)
    (folder / "test.log").write_text(result.stdout + result.stderr, encoding="utf-8")
    outcomes = cocotb_outcomes(Path("build") / build_tag)
    return result.returncode == 0 and outcomes.get(split_test(test)[1]) is False


def prove_equivalent(row, work, timeout):
    """Run the row's eqy proof, if it has one, between rtl/ and the mutated copy."""
    template = Path("dv/mutants/eqy") / f"{row['id']}.eqy"
    if not template.exists():
        return False
    folder = (Path(work) / row["id"] / "eqy").resolve()
    shutil.rmtree(folder, ignore_errors=True)
    folder.mkdir(parents=True)
    text = template.read_text().replace("@ROOT@", str(Path.cwd().resolve()))
    text = text.replace("@MUTANT@", str((Path(work) / row["id"]).resolve()))
    (folder / "proof.eqy").write_text(text)
    try:
        result = subprocess.run(["eqy", "-f", "proof.eqy"], cwd=folder, capture_output=True,
                                text=True, timeout=timeout)
    except subprocess.TimeoutExpired:
        return False
    (folder / "eqy.log").write_text(result.stdout + result.stderr)
    return result.returncode == 0 and "Successfully proved designs equivalent" in result.stdout


def main():
    parser = argparse.ArgumentParser()
    parser.add_argument("--table", default="dv/mutants/mutants.csv")
    parser.add_argument("--work", default="build/mutants")
    parser.add_argument("--timeout", type=int, default=1800)
    parser.add_argument("--jobs", type=int, default=max(1, len(os.sched_getaffinity(0)) // 2))
    parser.add_argument("--only", nargs="+", metavar="ID",
                        help="run only these rows (and the control runs of their narrowed tests)")
    args = parser.parse_args()

    rows = list(csv.DictReader(open(args.table)))
    if args.only:
        unknown = set(args.only) - {row["id"] for row in rows}
        if unknown:
            parser.error(f"no such rows in {args.table}: {' '.join(sorted(unknown))}")
        rows = [row for row in rows if row["id"] in args.only]
    missing = {row["id"] for row in rows if not line_found(row)}
    waiver_file = Path(args.table).with_name("waivers.csv")
    waived = {}
    if waiver_file.exists():
        waived = {row["id"]: row["reason"] for row in csv.DictReader(waiver_file.open())}

    # Run order. Rows that pass their whole test (equivalent or waived) go first, so that
    # the workers finish together. The rows of one test file are spread out, because
    # two builds of one unit at once both miss the compiler cache.
    def whole_run(row):
        return row["id"] in waived or (Path("dv/mutants/eqy") / f"{row['id']}.eqy").exists()

    ready = sorted((row for row in rows if row["test"] and row["id"] not in missing),
                   key=lambda row: not whole_run(row))
    rows_of_file = {}
    wave = {}
    for row in ready:
        test_file = row["test"].split("::")[0]
        rows_of_file[test_file] = rows_of_file.get(test_file, 0) + 1
        wave[row["id"]] = rows_of_file[test_file]
    ready.sort(key=lambda row: (wave[row["id"]], not whole_run(row)))
    narrowed = sorted({row["test"] for row in ready if split_test(row["test"])[1]})
    with ThreadPoolExecutor(max_workers=args.jobs) as pool:
        controls = pool.map(lambda item: run_control(item[1], item[0], args.work, args.timeout),
                            enumerate(narrowed))
        outcomes = dict(zip((row["id"] for row in ready),
                            pool.map(lambda row: run_one(row, args.work, args.timeout), ready)))
        passes_alone = dict(zip(narrowed, controls))
    for test in narrowed:
        print(f"control: {test} {'passes' if passes_alone[test] else 'FAILS'} alone on the unchanged RTL")

    counts = {"killed": 0, "equivalent": 0, "survived": 0, "waived": 0, "error": 0, "waiting": 0}
    for row in rows:
        if row["id"] in missing:
            counts["error"] += 1
            print(f"{row['id']}: error, old text not at line {row['line']} of {row['file']} "
                  "and not once elsewhere in it: bring the line number up to date, or take "
                  "the row out of the table by hand if the statement is gone")
            continue
        if not row["test"]:
            counts["waiting"] += 1
            print(f"{row['id']}: waiting, its unit's tests have not joined the run")
            continue
        outcome, note = outcomes[row["id"]]
        if outcome == "killed" and not passes_alone.get(row["test"], True):
            outcome, note = "error", f"{row['test']} fails alone on the unchanged RTL (not a kill)"
        if outcome == "survived" and row["id"] in waived:
            outcome, note = "waived", f"survived, waived: {waived[row['id']]}"
        counts[outcome] += 1
        print(f"{row['id']}: {outcome}, {note}")
    print("mutants: " + ", ".join(f"{value} {key}" for key, value in counts.items()))
    return 1 if counts["survived"] or counts["error"] else 0


if __name__ == "__main__":
    sys.exit(main())
