"""Builds a unit or the top with Verilator and runs its cocotb modules.

MCF_RTL_DIR points the build at another copy of rtl/ (the mutant runs use
it), and MCF_BUILD_TAG keeps such builds apart from the normal ones.
"""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("MCF_RTL_DIR", ROOT / "rtl")).resolve()
CHECKERS = ROOT / "dv" / "checkers"
BUILD = ROOT / "build" / os.environ.get("MCF_BUILD_TAG", "sim")
SIM_SEED = int(os.environ.get("MCF_SIM_SEED", "7"))

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
    "-CFLAGS",
    "-O1",
]
PLUSARGS = ["+verilator+rand+reset+2", f"+verilator+seed+{SIM_SEED}"]

# MCF_COVERAGE=1 instruments line, branch and cover-point coverage; every run
# then leaves coverage.dat in its working folder for scripts/coverage_report.py
COVERAGE = os.environ.get("MCF_COVERAGE", "0") == "1"
if COVERAGE:
    BUILD_ARGS += ["--coverage-line", "--coverage-user"]


def filelist(*names):
    """RTL sources of the named file lists (rtl/NAME.f), in order, each once."""
    sources = []
    for name in ("mcf_ram_1r1w", "mcf_fifo"):
        sources.append(RTL / f"{name}.v")
    sources += sorted((RTL / "macros").glob("*.v"))
    for name in names:
        listing = RTL / f"{name}.f"
        if not listing.exists():
            raise FileNotFoundError(f"{listing} is missing")
        for line in listing.read_text().splitlines():
            line = line.split("//")[0].strip()
            if line and not line.startswith(("+", "-")):
                path = RTL / Path(line).relative_to("rtl")
                if path not in sources:
                    sources.append(path)
    return sources


def with_checkers(sources):
    """The sources plus the bound checker of every module that has one."""
    checkers = [CHECKERS / f"{path.stem}_checker.sv" for path in sources]
    return list(sources) + [path for path in checkers if path.exists()]


def run(name, toplevel, sources, modules, test_dir, parameters=None, extra_sources=()):
    """Build once into build/<tag>/<name> and run each cocotb module; fail on any failure.

    The modules are imported from test_dir and run with build/<tag>/<name>/<module> as the
    working folder, so their output files stay out of the source tree.
    """
    build_dir = BUILD / name
    runner = get_runner("verilator")
    runner.build(
        sources=with_checkers(sources) + list(extra_sources),
        includes=[RTL],
        hdl_toplevel=toplevel,
        build_args=BUILD_ARGS,
        parameters=parameters or {},
        build_dir=build_dir,
        timescale=("1ns", "1ps"),
    )
    failures = []
    for module in modules:
        results_xml = build_dir / module / "results.xml"
        runner.test(
            test_module=module,
            hdl_toplevel=toplevel,
            build_dir=build_dir,
            test_dir=build_dir / module,
            seed=SIM_SEED,
            plusargs=PLUSARGS,
            extra_env={"PYTHONPATH": os.pathsep.join([str(test_dir), str(ROOT / "dv"),
                                                      os.environ.get("PYTHONPATH", "")])},
            results_xml=str(results_xml),
        )
        total, failed = get_results(results_xml)
        if total == 0:
            failures.append(f"{module}: no cocotb test ran")
        elif failed:
            failures.append(f"{module}: {failed} of {total} cocotb tests failed")
    assert not failures, "; ".join(failures)
