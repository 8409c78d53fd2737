"""Reorder store and window combiner unit testbenches, alone and behind the FFT."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_combiner(seed):
    cocotb_build.run("combiner", "mcf_combiner_harness", cocotb_build.filelist("combiner"),
                     ["test_combiner"], HERE, extra_sources=[HERE / "mcf_combiner_harness.v"],
                     seed=seed)


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_fft_chain(seed):
    cocotb_build.run("fft_chain", "mcf_fft_chain_harness", cocotb_build.filelist("fft", "combiner"),
                     ["test_fft_chain"], HERE, extra_sources=[HERE / "mcf_fft_chain_harness.v"],
                     seed=seed)
