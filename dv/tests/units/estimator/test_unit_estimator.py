"""Fine estimator unit testbench."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_estimator():
    cocotb_build.run("estimator", "mcf_fine_estimator", cocotb_build.filelist("estimator"),
                     ["test_estimator"], HERE)
