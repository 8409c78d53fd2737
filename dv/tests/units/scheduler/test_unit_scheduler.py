"""Scheduler unit testbench."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_scheduler():
    cocotb_build.run("scheduler", "tb_scheduler", cocotb_build.filelist("scheduler"),
                     ["test_scheduler"], HERE, extra_sources=[HERE / "tb_scheduler.sv"])
