"""Register block unit testbench."""

from pathlib import Path

import pytest

import cocotb_build


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_registers(seed):
    cocotb_build.run("registers", "mcf_registers", cocotb_build.filelist("registers"),
                     ["test_mcf_registers"], Path(__file__).parent, seed=seed)
