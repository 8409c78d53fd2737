"""Top-level cocotb modules of the control group."""

import pytest

from top_groups import GROUPS, run_module


@pytest.mark.parametrize("module", GROUPS["control"])
def test_top(module):
    run_module("control", module)
