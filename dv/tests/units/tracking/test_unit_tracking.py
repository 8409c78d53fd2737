"""Tracking capture and tracking loop unit testbench."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent

# Initial states in which mcf_track_loop_checker fires before the first reset
LOOP_BEFORE_RESET = {
    5: "one_step_at_a_time of the tracking loop checker fails at time 0, before the first reset",
}


@pytest.mark.parametrize("seed", cocotb_build.unit_seeds(LOOP_BEFORE_RESET))
def test_tracking(seed):
    cocotb_build.run("tracking", "mcf_tracking_harness", cocotb_build.filelist("tracking"),
                     ["test_capture", "test_loop"], HERE,
                     extra_sources=[HERE / "mcf_tracking_harness.v"], seed=seed)
