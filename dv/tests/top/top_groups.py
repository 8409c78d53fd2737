"""Groups of top-level cocotb modules, each built once into its own folder."""

import os
from pathlib import Path

from cocotb_tools.runner import get_results, get_runner

import cocotb_build

HERE = Path(__file__).resolve().parent

# Each group is a pytest file of its own, so pytest-xdist runs the groups on
# separate workers; the modules of one group share its build.
GROUPS = {
    "demodulator": ["test_bins", "test_mixed_sizes", "test_utilization", "test_window_loss"],
    "latency": ["test_latency", "test_isolation", "test_fairness"],
    "control": sorted(path.stem for path in HERE.glob("test_control*.py"))
    + ["test_reconfig", "test_tracking", "test_estimate_order"],
    "acquisition": ["test_acquisition"],
}

# One module also runs from these random initial states, in its group's own build. The
# group's normal run uses MCF_SIM_SEED (7 unless set).
SEEDED_GROUP = "demodulator"
SEEDED_MODULE = "test_mixed_sizes"
INITIAL_STATE_SEEDS = (5, 23, 41)


def run_module(group, module):
    cocotb_build.run(f"top_{group}", "mcf_top", cocotb_build.filelist("mcf_top"), [module], HERE)


def build_group(group):
    """Build the group's mcf_top (a no-op when it is up to date) and return the runner."""
    runner = get_runner("verilator")
    runner.build(
        sources=cocotb_build.with_checkers(cocotb_build.filelist("mcf_top")),
        includes=[cocotb_build.RTL],
        hdl_toplevel="mcf_top",
        build_args=cocotb_build.BUILD_ARGS,
        build_dir=cocotb_build.BUILD / f"top_{group}",
        timescale=("1ns", "1ps"),
    )
    return runner


def run_seeded(runner, group, module, seed):
    """Run one module of a built group from the random initial state of seed; the stimulus
    seed stays MCF_SIM_SEED, so every initial state sees the same stimulus. Fails on any failed
    or missing cocotb test."""
    build_dir = cocotb_build.BUILD / f"top_{group}"
    work = build_dir / module / f"seed{seed}"
    results_xml = work / "results.xml"
    runner.test(
        test_module=module,
        hdl_toplevel="mcf_top",
        build_dir=build_dir,
        test_dir=work,
        seed=cocotb_build.SIM_SEED,
        plusargs=["+verilator+rand+reset+2", f"+verilator+seed+{seed}"],
        extra_env={"PYTHONPATH": os.pathsep.join([str(HERE), str(cocotb_build.ROOT / "dv"), os.environ.get("PYTHONPATH", "")])},
        results_xml=str(results_xml),
    )
    total, failed = get_results(results_xml)
    assert total, f"{module} from initial state {seed}: no cocotb test ran"
    assert not failed, f"{module} from initial state {seed}: {failed} of {total} cocotb tests failed"
