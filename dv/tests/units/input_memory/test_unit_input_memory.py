"""Input memory testbench at full size, at the reduced size and as a single group."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent

SIZES = [40960, 8192, 1024]


@pytest.mark.parametrize("seed", cocotb_build.UNIT_SEEDS)
@pytest.mark.parametrize("words", SIZES)
def test_input_memory(words, seed):
    cocotb_build.run(f"input_memory_{words}", "mcf_input_memory",
                     cocotb_build.filelist("input_memory"), ["test_input_memory"], HERE,
                     parameters={"INPUT_WORDS": words}, seed=seed)
