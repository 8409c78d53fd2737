"""Acquisition unit testbenches: the gather alone, and the controller with the search and the estimator."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent
RTL = cocotb_build.RTL


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_gather(seed):
    sources = cocotb_build.filelist("retention") + [RTL / "mcf_window_taps.v",
                                                    RTL / "mcf_acquisition_gather.v"]
    cocotb_build.run("acquisition_gather", "mcf_acquisition_gather_harness", sources, ["test_gather"],
                     HERE, extra_sources=[HERE / "mcf_acquisition_gather_harness.v"],
                     seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_acquisition(seed):
    sources = cocotb_build.filelist("retention", "search", "estimator", "acquisition")
    cocotb_build.run("acquisition", "mcf_acquisition_harness", sources, ["test_controller"], HERE,
                     extra_sources=[HERE / "mcf_acquisition_harness.v"], seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_top_smoke(seed):
    cocotb_build.run("acquisition_top", "mcf_top", cocotb_build.filelist("mcf_top"),
                     ["test_top_smoke"], HERE, seed=seed)
