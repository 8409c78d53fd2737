"""Tracking capture and tracking loop unit testbench."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_tracking():
    cocotb_build.run("tracking", "mcf_tracking_harness", cocotb_build.filelist("tracking"),
                     ["test_capture", "test_loop", "test_loop_order"], HERE,
                     extra_sources=[HERE / "mcf_tracking_harness.v"])
