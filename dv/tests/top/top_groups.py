"""Groups of top-level cocotb modules, which share one model of mcf_top."""

import ast
from pathlib import Path

import cocotb_build

HERE = Path(__file__).resolve().parent

# Each group is a pytest file of its own
GROUPS = {
    "demodulator": ["test_bins", "test_mixed_sizes", "test_utilization", "test_window_loss"],
    "latency": ["test_latency", "test_isolation", "test_fairness"],
    "control": sorted(path.stem for path in HERE.glob("test_control*.py"))
    + ["test_reconfig", "test_tracking", "test_estimate_order", "test_waiting_records"],
    "acquisition": ["test_acquisition"],
}

# The acquisition module runs in parts, so that its long accuracy runs can go to
# workers of their own
ACQUISITION_PARTS = {
    "single": ["accuracy_hanning_single"],
    "split": ["accuracy_hanning_split"],
    "others": ["accuracy_hanning_doubled", "accuracy_order_two_single",
               "accuracy_order_three_doubled"],
    "cases": ["split_peaks", "range_edges", "split_while_buffers_held",
              "small_records_beside_doubled_analysis", "abort_during_analysis"],
    "sweep": ["abort_sweep"],
    "tail": ["abort_near_end", "disable_at_write_back"],
    "latency": ["latency_all_acquiring"],
}


def cocotb_tests(module):
    """Names of the cocotb tests of a module in this folder."""
    tree = ast.parse((HERE / f"{module}.py").read_text())
    return {node.name for node in tree.body if isinstance(node, ast.AsyncFunctionDef)
            and any("cocotb.test" in ast.unparse(decorator) for decorator in node.decorator_list)}


# A test left out of every part would never run
_named = [test for tests in ACQUISITION_PARTS.values() for test in tests]
assert len(_named) == len(set(_named)), "a test of test_acquisition is in two parts"
assert set(_named) == cocotb_tests("test_acquisition"), "the parts must name every test of test_acquisition"

# One module also runs from these random initial states. The group's normal run uses
# MCF_SIM_SEED (7 unless set).
SEEDED_GROUP = "demodulator"
SEEDED_MODULE = "test_mixed_sizes"
INITIAL_STATE_SEEDS = (5, 23, 41)


def run_module(group, module, part=None, seed=None):
    """Run one module of a group in the shared model, optionally one part of its tests or
    from the random initial state of seed."""
    cocotb_build.run(f"top_{group}", "mcf_top", cocotb_build.filelist("mcf_top"), [module], HERE,
                     seed=seed, part=part)
