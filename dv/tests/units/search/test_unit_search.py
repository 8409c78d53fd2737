"""Magnitude and coarse search unit testbenches."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_magnitude():
    cocotb_build.run("magnitude", "mcf_magnitude", [cocotb_build.RTL / "mcf_magnitude.v"],
                     ["test_magnitude"], HERE)


def test_magnitude_narrow():
    cocotb_build.run("magnitude_narrow", "mcf_magnitude", [cocotb_build.RTL / "mcf_magnitude.v"],
                     ["test_magnitude"], HERE, parameters={"WIDTH": 18, "TAG_W": 3})


def test_coarse_search():
    cocotb_build.run("coarse_search", "mcf_search_harness", cocotb_build.filelist("search"),
                     ["test_coarse_search"], HERE, extra_sources=[HERE / "mcf_search_harness.v"])
