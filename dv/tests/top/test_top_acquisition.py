"""Top-level cocotb modules of the acquisition group."""

import pytest

from top_groups import GROUPS, run_module


@pytest.mark.parametrize("module", GROUPS["acquisition"])
def test_top(module):
    run_module("acquisition", module)
