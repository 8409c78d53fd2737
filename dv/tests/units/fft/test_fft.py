"""FFT pipeline unit testbenches: the full bench against numpy.fft and the smoke set."""

from pathlib import Path

import cocotb_build

HERE = Path(__file__).parent


def test_fft():
    cocotb_build.run("fft", "mcf_fft_pipeline", cocotb_build.filelist("fft"),
                     ["fft_tests", "test_fft_smoke"], HERE)
