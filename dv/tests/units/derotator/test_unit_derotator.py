"""Derotator and retention buffer unit testbenches."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_derotator(seed):
    cocotb_build.run("derotator", "mcf_derotator", cocotb_build.filelist("derotator"),
                     ["test_derotator"], HERE, seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_retention(seed):
    cocotb_build.run("retention", "mcf_retention", cocotb_build.filelist("retention"),
                     ["test_retention"], HERE, seed=seed)
