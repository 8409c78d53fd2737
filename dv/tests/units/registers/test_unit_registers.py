"""Register block unit testbench."""

from pathlib import Path

import cocotb_build


def test_registers():
    cocotb_build.run("registers", "mcf_registers", cocotb_build.filelist("registers"),
                     ["test_mcf_registers"], Path(__file__).parent)
