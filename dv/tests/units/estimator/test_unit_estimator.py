"""Fine estimator unit testbench."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_estimator(seed):
    cocotb_build.run("estimator", "mcf_fine_estimator", cocotb_build.filelist("estimator"),
                     ["test_estimator"], HERE, seed=seed)
