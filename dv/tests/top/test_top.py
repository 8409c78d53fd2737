"""Builds mcf_top once with Verilator and runs each top-level cocotb module."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).resolve().parent

TOP_MODULES = [
    "test_bins",
    "test_mixed_sizes",
    "test_latency",
    "test_utilization",
    "test_window_loss",
    "test_isolation",
]
CONTROL_MODULES = sorted(path.stem for path in HERE.glob("test_control*.py"))


@pytest.mark.parametrize("module", TOP_MODULES + CONTROL_MODULES)
def test_top(module):
    cocotb_build.run("top", "mcf_top", cocotb_build.filelist("mcf_top"), [module], HERE)
