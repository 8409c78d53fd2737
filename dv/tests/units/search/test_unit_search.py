"""Magnitude and coarse search unit testbenches, with stimulus and initial state from each seed."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_magnitude(seed):
    cocotb_build.run("magnitude", "mcf_magnitude", [cocotb_build.RTL / "mcf_magnitude.v"],
                     ["test_magnitude"], HERE, seed=seed, vary_stimulus=True)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_magnitude_narrow(seed):
    cocotb_build.run("magnitude_narrow", "mcf_magnitude", [cocotb_build.RTL / "mcf_magnitude.v"],
                     ["test_magnitude"], HERE, parameters={"WIDTH": 18, "TAG_W": 3}, seed=seed,
                     vary_stimulus=True)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_coarse_search(seed):
    cocotb_build.run("coarse_search", "mcf_search_harness", cocotb_build.filelist("search"),
                     ["test_coarse_search"], HERE, extra_sources=[HERE / "mcf_search_harness.v"],
                     seed=seed, vary_stimulus=True)
