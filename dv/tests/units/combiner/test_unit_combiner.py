"""Reorder store and window combiner unit testbenches, alone and behind the FFT."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_combiner():
    cocotb_build.run("combiner", "mcf_combiner_harness", cocotb_build.filelist("combiner"),
                     ["test_combiner"], HERE, extra_sources=[HERE / "mcf_combiner_harness.v"])


def test_fft_chain():
    cocotb_build.run("fft_chain", "mcf_fft_chain_harness", cocotb_build.filelist("fft", "combiner"),
                     ["test_fft_chain"], HERE, extra_sources=[HERE / "mcf_fft_chain_harness.v"])
