"""Groups of top-level cocotb modules, each built once into its own folder."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).resolve().parent

# Each group is a pytest file of its own, so pytest-xdist runs the groups on
# separate workers; the modules of one group share its build.
GROUPS = {
    "demodulator": ["test_bins", "test_mixed_sizes", "test_utilization", "test_window_loss"],
    "latency": ["test_latency", "test_isolation", "test_fairness"],
    "control": sorted(path.stem for path in HERE.glob("test_control*.py"))
    + ["test_reconfig", "test_tracking"],
    "acquisition": ["test_acquisition"],
}


def run_module(group, module):
    cocotb_build.run(f"top_{group}", "mcf_top", cocotb_build.filelist("mcf_top"), [module], HERE)
