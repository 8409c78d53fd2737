"""Divider unit testbench, at the default widths and at a narrow set."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent

NARROW = {"NUMERATOR_W": 24, "DENOMINATOR_W": 16, "INTEGER_W": 0, "FRACTION_W": 20, "TAG_W": 3}


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_divider(seed):
    cocotb_build.run("divider", "mcf_divider", cocotb_build.filelist("divider"),
                     ["test_divider"], HERE, seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_divider_narrow(seed):
    cocotb_build.run("divider_narrow", "mcf_divider", cocotb_build.filelist("divider"),
                     ["test_divider"], HERE, parameters=NARROW, seed=seed)
