"""RAM wrapper testbench, as flops and tiled from each register file macro shape."""

from pathlib import Path

import pytest

import cocotb_build

HERE = Path(__file__).parent

SHAPES = {
    "flops_16x8": {"WIDTH": 8, "DEPTH": 16},
    "macro_32x289": {"WIDTH": 289, "DEPTH": 32},
    "macro_62x93": {"WIDTH": 93, "DEPTH": 62},
    "macro_510x93": {"WIDTH": 93, "DEPTH": 510},
    "macro_768x12": {"WIDTH": 12, "DEPTH": 768},
    "macro_192x48": {"WIDTH": 48, "DEPTH": 192},
    "macro_16x300": {"WIDTH": 300, "DEPTH": 16},
}


@pytest.mark.parametrize("shape", sorted(SHAPES))
def test_ram(shape):
    cocotb_build.run(f"ram_{shape}", "mcf_ram_1r1w", cocotb_build.filelist(),
                     ["test_ram"], HERE, parameters=SHAPES[shape])
