"""Scheduler unit testbench, one build shared by both test modules."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


def run(module, seed):
    cocotb_build.run("scheduler", "tb_scheduler", cocotb_build.filelist("scheduler", "input_memory"), [module],
                     HERE, extra_sources=[HERE / "tb_scheduler.sv"], seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_scheduler(seed):
    run("test_scheduler", seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_scheduler_rules(seed):
    run("test_scheduler_rules", seed)
