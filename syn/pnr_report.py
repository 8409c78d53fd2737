#!/usr/bin/env python3
"""One row per layout run from the OpenROAD flow's reports (make pnr)."""

import json
import math
import re
import sys
from pathlib import Path

CORNERS = ("WC", "BC")
HEADER = ["run", "cells", "macros", "area um2", "util %", "WC setup", "WC hold", "BC setup",
          "BC hold", "WC reset", "BC reset", "DRC", "unrouted", "result"]
MACRO_BITS = 4096
CORNER_LINE = re.compile(r"corner (\w+) setup (-?\d+(?:\.\d+)?) hold (-?\d+(?:\.\d+)?)")
UNROUTED_LINE = re.compile(r"unrouted_nets (\d+)")
RESET_LINE = re.compile(r"corner (\w+) reset setup (-?\d+(?:\.\d+)?) hold (-?\d+(?:\.\d+)?) "
                        r"endpoints (\d+)")
LEF_LINE = re.compile(r"LEF file: (\S+)\.lef, ")
BLOCK_HOLD_LINE = re.compile(r"block (\S+) pin (\S+) corner (\w+) hold (none|-?\d+(?:\.\d+)?)")
SPREAD_LINE = re.compile(r"output (\S+) corner (\w+) spread (-?\d+(?:\.\d+)?)")
LIBERTY_LINE = re.compile(r"read_liberty -corner (\w+) (\S+)")


def flow_folder(run, kind):
    folders = list((run / kind / "asap7").glob("*/base"))
    if len(folders) != 1:
        raise RuntimeError(f"{run}: expected one {kind}/asap7/<design>/base folder")
    return folders[0]


def metrics(path, keys):
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    data = json.loads(path.read_text())
    missing = [key for key in keys if key not in data]
    if missing:
        raise RuntimeError(f"{path}: no {', '.join(missing)}")
    return [data[key] for key in keys]


def corner_report(path):
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    slack = {}
    unrouted = None
    for line in path.read_text().splitlines():
        corner = CORNER_LINE.fullmatch(line.strip())
        count = UNROUTED_LINE.fullmatch(line.strip())
        if corner and corner.group(1) not in slack:
            slack[corner.group(1)] = (float(corner.group(2)), float(corner.group(3)))
        elif count and unrouted is None:
            unrouted = int(count.group(1))
        else:
            raise RuntimeError(f"{path}: unparsed line '{line}'")
    if set(slack) != set(CORNERS) or unrouted is None:
        raise RuntimeError(f"{path}: needs both corners and the unrouted count")
    return slack, unrouted


def reset_report(path):
    """Worst reset setup and hold slack per corner, or None for a run without rst_n."""
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    lines = [line.strip() for line in path.read_text().splitlines() if line.strip()]
    if lines == ["reset none"]:
        return None
    slack = {}
    for line in lines:
        match = RESET_LINE.fullmatch(line)
        if not match or match.group(1) in slack:
            raise RuntimeError(f"{path}: unparsed line '{line}'")
        slack[match.group(1)] = (float(match.group(2)), float(match.group(3)))
    if set(slack) != set(CORNERS):
        raise RuntimeError(f"{path}: needs both corners")
    return slack


def modified(path):
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    return path.stat().st_mtime


def check_current(run, logs, reports, results):
    """Fail reports that an older layout left behind"""
    # A later flow run that stopped early leaves a newer stage log or database
    final = modified(reports / "6_corners.rpt")
    stages = [*logs.glob("[1-5]_*"), *logs.glob("6_1_fill*"), *results.glob("*.odb"),
              results / "mem.json"]
    for stage in stages:
        if modified(stage) > final:
            raise RuntimeError(f"{run}: {stage.name} is newer than 6_corners.rpt, "
                               f"so a later flow run did not finish")
    if modified(reports / "6_reset.rpt") < final:
        raise RuntimeError(f"{run}: 6_reset.rpt is older than 6_corners.rpt")


def log_text(path):
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    return path.read_text(errors="replace")


def block_report(path, final):
    """Hold through the outputs of the blocks read and the arrival spread at the run's outputs"""
    if modified(path) < final:
        raise RuntimeError(f"{path} is older than 6_corners.rpt")
    holds = {}
    spreads = {}
    for line in path.read_text().splitlines():
        hold = BLOCK_HOLD_LINE.fullmatch(line.strip())
        spread = SPREAD_LINE.fullmatch(line.strip())
        if hold:
            # Every instance of a block writes its own line, and the worst one counts
            key = hold.group(1, 2, 3)
            found = [] if hold.group(4) == "none" else [float(hold.group(4))]
            found += [] if holds.get(key) is None else [holds[key]]
            holds[key] = min(found, key=lambda value: (value, math.copysign(1, value)),
                             default=None)
        elif spread and spread.group(1, 2) not in spreads:
            spreads[spread.group(1, 2)] = float(spread.group(3))
        else:
            raise RuntimeError(f"{path}: unparsed line '{line}'")
    return holds, spreads


def model_hold_misses(run, module, holds, block_spreads):
    """Hold through a block's outputs, less what the block's timing model hides"""
    misses = []
    for corner in CORNERS:
        if not any(key[0] == module and key[2] == corner for key in holds):
            raise RuntimeError(f"{run}: no hold through the outputs of {module} at {corner}")
    for (name, pin, corner), hold in holds.items():
        if name != module or hold is None:
            continue
        if (pin, corner) not in block_spreads:
            raise RuntimeError(f"{run}: no arrival spread for {module} output {pin} at {corner}")
        spread = block_spreads[pin, corner]
        if math.copysign(1, hold) < 0 or hold < spread:
            misses.append(f"{run.name}: hold through {module} output {pin} at {corner} is "
                          f"{hold - spread:.3f} ps ({hold:.3f} ps in the model, which hides "
                          f"{spread:.3f} ps)")
    return misses


def block_runs(run, logs, reports, results):
    """Runs whose abstracts this run read, each model read at its own corner, and the
    hold misses through their outputs"""
    read = [set(LIBERTY_LINE.findall(log_text(logs / name)))
            for name in ("6_report.log", "6_reset.log")]
    blocks = []
    misses = []
    holds = None
    for stem in map(Path, LEF_LINE.findall(log_text(logs / "1_synth.log"))):
        # Platform views are not in a flow result folder
        if len(stem.parents) < 5 or stem.parents[3].name != "results":
            continue
        abstract = [stem.with_name(f"{stem.name}.lef")]
        for corner in CORNERS:
            model = stem.with_name(f"{stem.name}_{corner}.lib")
            if any((corner, str(model)) not in models for models in read):
                raise RuntimeError(f"{run}: no {corner} timing read from {model}")
            abstract.append(model)

        # The abstract must come from the block's last layout, and this run must have read it
        block = stem.parents[4]
        signed = modified(flow_folder(block, "reports") / "6_corners.rpt")
        if any(modified(path) < signed for path in abstract):
            raise RuntimeError(f"{run}: the abstract of {block.name} is older than its layout")
        final = modified(reports / "6_corners.rpt")
        if (modified(abstract[0]) > modified(results / "1_synth.odb")
                or any(modified(model) > final for model in abstract[1:])):
            raise RuntimeError(f"{run}: the abstract of {block.name} was rewritten after this run "
                               f"read it")
        blocks.append(block)

        if holds is None:
            holds, _ = block_report(reports / "6_blocks.rpt", final)
        _, spreads = block_report(flow_folder(block, "reports") / "6_blocks.rpt", signed)
        misses += model_hold_misses(run, stem.name, holds, spreads)
    return blocks, misses


def writable_memories(path):
    """Writable memories over the macro threshold that were not mapped to macros."""
    if not path.is_file():
        raise RuntimeError(f"missing {path}")
    found = []
    for module, info in json.loads(path.read_text())["modules"].items():
        for name, cell in info["cells"].items():
            if not cell["type"].startswith("$mem"):
                continue
            parameters = cell["parameters"]
            bits = int(parameters["SIZE"], 2) * int(parameters["WIDTH"], 2)
            if bits > MACRO_BITS and int(parameters.get("WR_PORTS", "0"), 2) > 0:
                found.append(f"{module}/{name}")
    return found


def run_row(run):
    logs = flow_folder(run, "logs")
    reports = flow_folder(run, "reports")
    results = flow_folder(run, "results")
    cells, macros, area, utilization = metrics(
        logs / "6_report.json",
        [
            "finish__design__instance__count__stdcell",
            "finish__design__instance__count__macros",
            "finish__design__instance__area",
            "finish__design__instance__utilization",
        ],
    )
    (drc,) = metrics(logs / "5_2_route.json", ["detailedroute__route__drc_errors"])
    slack, unrouted = corner_report(reports / "6_corners.rpt")
    reset = reset_report(reports / "6_reset.rpt")
    memories = writable_memories(results / "mem.json")
    if memories:
        raise RuntimeError(f"{run}: RAM over {MACRO_BITS} bits left as logic: {memories}")
    check_current(run, logs, reports, results)
    blocks, misses = block_runs(run, logs, reports, results)
    for miss in misses:
        print(f"pnr_report: {miss}", file=sys.stderr)
    blocks_passed = not misses
    for block in blocks:
        if not report_row(block)[1]:
            print(f"pnr_report: {run.name} reads {block.name}, which fails", file=sys.stderr)
            blocks_passed = False

    # A slack between -0.05 and 0 ps is written as -0.0, which compares equal to zero
    checked = [value for pair in list(slack.values()) + (list(reset.values()) if reset else [])
               for value in pair]
    passed = (blocks_passed and drc == 0 and unrouted == 0
              and all(math.copysign(1, value) > 0 for value in checked))
    row = [run.name, str(cells), str(macros), f"{area:.0f}", f"{100 * utilization:.1f}"]
    for corner in CORNERS:
        row += [f"{slack[corner][0]:.1f}", f"{slack[corner][1]:.1f}"]
    for corner in CORNERS:
        row += [f"{reset[corner][0]:.1f}/{reset[corner][1]:.1f}" if reset else "none"]
    row += [str(drc), str(unrouted), "pass" if passed else "FAIL"]
    return row, passed


def report_row(run):
    try:
        return run_row(Path(run))
    except (RuntimeError, KeyError, ValueError) as error:
        print(f"pnr_report: {error}", file=sys.stderr)
        return [Path(run).name, "no report"] + [""] * (len(HEADER) - 3) + ["FAIL"], False


def main(runs):
    if not runs:
        sys.exit("usage: pnr_report.py build/pnr/<run> ...")
    rows = []
    failed = False
    for run in runs:
        row, passed = report_row(run)
        rows.append(row)
        failed |= not passed
    widths = [max(len(row[i]) for row in rows + [HEADER]) for i in range(len(HEADER))]
    for row in [HEADER] + rows:
        print("  ".join(text.rjust(width) for text, width in zip(row, widths)))
    sys.exit(1 if failed else 0)


if __name__ == "__main__":
    main(sys.argv[1:])
