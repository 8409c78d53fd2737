"""Scheduler unit testbench, one build shared by both test modules."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def run(module):
    cocotb_build.run("scheduler", "tb_scheduler", cocotb_build.filelist("scheduler"), [module],
                     HERE, extra_sources=[HERE / "tb_scheduler.sv"])


def test_scheduler():
    run("test_scheduler")


def test_scheduler_rules():
    run("test_scheduler_rules")
