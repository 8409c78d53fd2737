"""Derotator and retention buffer unit testbenches."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_derotator():
    cocotb_build.run("derotator", "mcf_derotator", cocotb_build.filelist("derotator"),
                     ["test_derotator"], HERE)


def test_retention():
    cocotb_build.run("retention", "mcf_retention", cocotb_build.filelist("retention"),
                     ["test_retention"], HERE)
