"""Ingress unit testbench."""

from pathlib import Path

import cocotb_build


def test_ingress():
    cocotb_build.run("ingress", "mcf_ingress", cocotb_build.filelist("ingress"), ["test_ingress"],
                     Path(__file__).parent)
