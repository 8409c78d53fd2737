"""Tracking capture and tracking loop unit testbench."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_tracking(seed):
    cocotb_build.run("tracking", "mcf_tracking_harness", cocotb_build.filelist("tracking"),
                     ["test_capture", "test_loop", "test_loop_order"], HERE,
                     extra_sources=[HERE / "mcf_tracking_harness.v"], seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_stale_marks(seed):
    cocotb_build.run("tracking_stale", "mcf_stale_harness", cocotb_build.filelist("tracking"),
                     ["test_stale"], HERE, extra_sources=[HERE / "mcf_stale_harness.v"], seed=seed)
