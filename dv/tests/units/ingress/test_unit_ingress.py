"""Ingress unit testbench."""

from pathlib import Path

import pytest

import cocotb_build


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_ingress(seed):
    cocotb_build.run("ingress", "mcf_ingress", cocotb_build.filelist("ingress"), ["test_ingress"],
                     Path(__file__).parent, seed=seed)
