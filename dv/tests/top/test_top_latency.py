"""Top-level cocotb modules of the latency group."""

import pytest

from top_groups import GROUPS, run_module


@pytest.mark.parametrize("module", GROUPS["latency"])
def test_top(module):
    run_module("latency", module)
