"""Top-level cocotb modules of the demodulator group."""

import pytest

from top_groups import GROUPS, run_module


@pytest.mark.parametrize("module", GROUPS["demodulator"])
def test_top(module):
    run_module("demodulator", module)
