"""Builds a unit or the top with Verilator and runs its cocotb modules.

MCF_RTL_DIR points the build at another copy of rtl/ (the mutant runs use
it), and MCF_BUILD_TAG keeps such builds apart from the normal ones.
"""

import fcntl
import hashlib
import os
import shutil
from pathlib import Path

import cocotb_tools.runner
from cocotb_tools.runner import get_results, get_runner

ROOT = Path(__file__).resolve().parents[2]
RTL = Path(os.environ.get("MCF_RTL_DIR", ROOT / "rtl")).resolve()
CHECKERS = ROOT / "dv" / "checkers"
BUILD = ROOT / "build" / os.environ.get("MCF_BUILD_TAG", "sim")
SIM_SEED = int(os.environ.get("MCF_SIM_SEED", "7"))
# Unit tests run from three random initial states, or from MCF_SIM_SEED alone when it is set
UNIT_SEEDS = [SIM_SEED] if "MCF_SIM_SEED" in os.environ else [7, 5, 23]

BUILD_ARGS = [
    "--assert",
    "-Wno-fatal",
    "-Wno-lint",
    "-Wno-style",
    "--x-assign",
    "unique",
    "--x-initial",
    "unique",
]


# The top-level testbenches touch only mcf_top's own ports and wires, so its model makes
# only that level public instead of the runner's --public-flat-rw. Verilator has to treat
# every public signal as writable from outside and evaluates the logic behind all of them
# whenever an input changes, which cost over 40 % of the top's simulation time. The unit
# harnesses reach into their units and keep everything public.
TOP_LEVEL_PUBLIC = {"mcf_top": ["--no-public-flat-rw", "--public-depth", "1"]}


def plusargs(seed):
    return ["+verilator+rand+reset+2", f"+verilator+seed+{seed}"]


# MCF_COVERAGE=1 instruments line, branch and cover-point coverage; every run
# then leaves coverage.dat in its working folder for scripts/coverage_report.py
COVERAGE = os.environ.get("MCF_COVERAGE", "0") == "1"
if COVERAGE:
    BUILD_ARGS += ["--coverage-line", "--coverage-user",
                   str(ROOT / "dv" / "coverage" / "coverage.vlt")]

# cocotb takes COVERAGE from the environment as its own switch for Python code
# coverage, which it cannot start here, so it must not leak into the simulations
os.environ.pop("COVERAGE", None)

# C++ jobs of one Verilator build (MCF_BUILD_JOBS, by default the cores we may use)
BUILD_JOBS = int(os.environ.get("MCF_BUILD_JOBS", "0")) or len(os.sched_getaffinity(0))
cocotb_tools.runner.MAX_PARALLEL_BUILD_JOBS = BUILD_JOBS

# The evaluation code is compiled at -O1, the code that runs once at start-up
# (constructors, coverage registration) at -O0: the coverage registration of the
# top is one function of over 20,000 lines, on which gcc spends over 25 minutes at
# -O1, and the simulation gains nothing from optimizing it. The Verilator runtime,
# which serves every VPI access of cocotb, is compiled at -O2, because it is small
# and ccache shares it between all models. Verilator's generated makefile takes the
# levels from these make variables.
OPT_LEVELS = "OPT_FAST=-O1 OPT_SLOW=-O0 OPT_GLOBAL=-O2"
os.environ["MAKEFLAGS"] = OPT_LEVELS

# Every model compiles the same Verilator runtime, and the mutant models of one
# unit differ in a few generated files, so the compiler goes through ccache
# where it is installed. The cache lives in build/ccache.
if shutil.which("ccache"):
    os.environ["MAKEFLAGS"] += " OBJCACHE=ccache"
    os.environ.setdefault("CCACHE_DIR", str(ROOT / "build" / "ccache"))
    os.environ.setdefault("CCACHE_BASEDIR", str(ROOT))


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


def run(name, toplevel, sources, modules, test_dir, parameters=None, extra_sources=(),
        seed=None, part=None, vary_stimulus=False):
    """Build the model and run each cocotb module in it; fail on any failure.

    Testbenches with the same top, sources and parameters share one model in
    build/<tag>/models. The modules are imported from test_dir and run with
    build/<tag>/<name>/<module> as the working folder, so their output files stay out
    of the source tree. A run with an explicit seed takes its random initial state from
    that seed and works in <module>/seed<seed> of that folder. It reuses the model,
    because the seed is a plusarg, and the stimulus seed of the cocotb modules stays
    SIM_SEED, so every initial state sees the same stimulus, unless vary_stimulus is set,
    which gives the cocotb modules the same seed as the initial state. A part (name, tests) runs only
    those cocotb tests of the modules and works in <module>/<name>.
    """
    if seed is None:
        seed = SIM_SEED
        folder = Path()
    else:
        folder = Path(f"seed{seed}")
    testcase = None
    if part is not None:
        folder = folder / part[0]
        testcase = list(part[1])
    sources = with_checkers(sources) + list(extra_sources)
    parameters = parameters or {}
    build_args = BUILD_ARGS + TOP_LEVEL_PUBLIC.get(toplevel, [])
    # make would keep objects compiled at other levels, so the levels are part of the key
    key = "\n".join([toplevel, OPT_LEVELS] + [str(path) for path in sources] + build_args
                     + [f"{item}={value}" for item, value in sorted(parameters.items())])
    model_dir = BUILD / "models" / f"{toplevel}-{hashlib.sha1(key.encode()).hexdigest()[:10]}"
    work_dir = BUILD / name
    runner = get_runner("verilator")

    # Test files that share a model may run on several pytest workers at once:
    # the first one builds it, the others wait and find it up to date
    model_dir.mkdir(parents=True, exist_ok=True)
    with open(model_dir / "build.lock", "w") as lock:
        fcntl.flock(lock, fcntl.LOCK_EX)
        runner.build(
            sources=sources,
            includes=[RTL],
            hdl_toplevel=toplevel,
            build_args=build_args,
            parameters=parameters,
            build_dir=model_dir,
            timescale=("1ns", "1ps"),
        )
    failures = []
    for module in modules:
        module_dir = work_dir / module / folder
        results_xml = module_dir / "results.xml"
        runner.test(
            test_module=module,
            hdl_toplevel=toplevel,
            build_dir=model_dir,
            test_dir=module_dir,
            testcase=testcase,
            seed=seed if vary_stimulus else SIM_SEED,
            plusargs=plusargs(seed),
            extra_env={"PYTHONPATH": os.pathsep.join([str(test_dir), str(ROOT / "dv"),
                                                      os.environ.get("PYTHONPATH", "")])},
            results_xml=str(results_xml),
        )
        total, failed = get_results(results_xml)
        if total == 0:
            failures.append(f"{module}: no cocotb test ran")
        elif testcase is not None and total != len(testcase):
            failures.append(f"{module}: {total} cocotb tests ran for the {len(testcase)} of {part[0]}")
        elif failed:
            failures.append(f"{module}: {failed} of {total} cocotb tests failed")
    assert not failures, "; ".join(failures)
