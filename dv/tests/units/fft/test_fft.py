"""FFT pipeline unit testbenches: the full bench against numpy.fft and the smoke set."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
def test_fft(seed):
    cocotb_build.run("fft", "mcf_fft_pipeline", cocotb_build.filelist("fft"),
                     ["fft_tests", "test_fft_smoke"], HERE, seed=seed)
