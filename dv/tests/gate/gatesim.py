"""Runs gate_top on the netlists of make synth (the unit list is the Makefile's) in Icarus with the ASAP7 cell models."""

import os
import re
import sys
import time
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[3]
HERE = Path(__file__).resolve().parent
CELL_GROUPS = ("AO", "INVBUF", "OA", "SEQ", "SIMPLE")


def cell_models(flow_home):
    """The platform's own Verilog models, one file per cell group, used where they lie."""
    folder = flow_home / "platforms" / "asap7" / "verilog" / "stdcell"
    models = []
    for group in CELL_GROUPS:
        found = sorted(folder.glob(f"asap7sc7p5t_{group}_RVT_*.v"))
        if len(found) != 1:
            sys.exit(f"gatesim: expected one {group} cell model in {folder}, found {len(found)}")
        models.append(found[0])
    return models


def netlists(names):
    """The netlists of make synth's units, the top's own level among them, none older than the RTL."""
    files = [Path(name).resolve() for name in names]
    if not files:
        sys.exit("gatesim: no netlists given")
    missing = [str(path) for path in files if not path.exists()]
    if missing:
        sys.exit(f"gatesim: netlists missing, run make synth: {' '.join(missing)}")
    oldest = min(path.stat().st_mtime for path in files)
    newer = [str(path) for path in sorted((ROOT / "rtl").rglob("*.v")) if path.stat().st_mtime > oldest]
    if newer:
        sys.exit(f"gatesim: RTL changed after the netlists were written, run make synth: {' '.join(newer)}")
    return files


def mixed_sources(files, build_dir):
    """RTL of mcf_top with the given unit netlists in place of their units.

    A unit netlist has no parameters, so the top is copied with the parameter
    overrides of those instances removed. Units keep their default sizes.
    """
    units = [path.stem[len("netlist_"):] for path in files]
    top = (ROOT / "rtl" / "mcf_top.v").read_text()
    for unit in units:
        top, found = re.subn(rf"{unit} #\(.*?\) u_", f"{unit} u_", top, flags=re.S)
        if not found and not re.search(rf"\b{unit} u_", top):
            sys.exit(f"gatesim: {unit} is not instantiated in mcf_top")
    build_dir.mkdir(parents=True, exist_ok=True)
    top_copy = build_dir / "mcf_top.v"
    top_copy.write_text(top)
    skipped = {f"rtl/{unit}.v" for unit in units} | {"rtl/mcf_top.v"}
    listed = (ROOT / "rtl" / "mcf_top.f").read_text().split()
    return [ROOT / name for name in listed if name not in skipped] + [top_copy] + files


def main():
    if len(sys.argv) < 3:
        sys.exit("usage: gatesim.py SYNTH_DIR NETLIST...")
    synth_dir = Path(sys.argv[1]).resolve()
    flow_home = Path(os.environ.get("FLOW_HOME", "/opt/orfs/flow"))
    files = netlists(sys.argv[2:])

    # Without the top's own level the other units run as RTL
    if any(path.name == "netlist_mcf_top.v" for path in files):
        build_dir = synth_dir / "gatesim"
        sources = files + sorted((ROOT / "rtl" / "macros").glob("*.v"))
    else:
        build_dir = synth_dir / ("gatesim_" + "_".join(path.stem[len("netlist_mcf_"):] for path in files))
        sources = mixed_sources(files, build_dir)
    sources += cell_models(flow_home)
    runner = get_runner("icarus")

    # The cell models' specify blocks are left out, so the run has zero delay
    start = time.monotonic()
    runner.build(
        sources=sources,
        hdl_toplevel="mcf_top",
        build_dir=build_dir,
        includes=[ROOT / "rtl"],
        build_args=["-gno-specify", "-Wno-timescale"],
        timescale=("1ns", "1ps"),
    )
    built = time.monotonic()

    # The runner hands its own sys.path to the simulator as PYTHONPATH
    sys.path[:0] = [str(HERE), str(ROOT / "dv" / "tests" / "top"), str(ROOT / "dv")]
    results_xml = build_dir / "results.xml"
    results_xml.unlink(missing_ok=True)
    runner.test(
        test_module="gate_top",
        hdl_toplevel="mcf_top",
        build_dir=build_dir,
        test_dir=build_dir,
        results_xml=str(results_xml),
    )
    finished = time.monotonic()
    total, failed = get_results(results_xml)
    print(f"gatesim: {total} tests, {failed} failed, build {built - start:.0f} s, run {finished - built:.0f} s")
    if total != 2 or failed:
        sys.exit(1)


if __name__ == "__main__":
    main()
