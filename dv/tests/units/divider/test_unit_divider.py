"""Divider unit testbench, at the default widths and at a narrow set."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent

NARROW = {"NUMERATOR_W": 24, "DENOMINATOR_W": 16, "INTEGER_W": 0, "FRACTION_W": 20, "TAG_W": 3}


def test_divider():
    cocotb_build.run("divider", "mcf_divider", cocotb_build.filelist("divider"),
                     ["test_divider"], HERE)


def test_divider_narrow():
    cocotb_build.run("divider_narrow", "mcf_divider", cocotb_build.filelist("divider"),
                     ["test_divider"], HERE, parameters=NARROW)
