"""Top-level cocotb modules of the acquisition group, the one module in parts."""

import pytest

from top_groups import ACQUISITION_PARTS, GROUPS, run_module


@pytest.mark.parametrize("part", sorted(ACQUISITION_PARTS))
@pytest.mark.parametrize("module", GROUPS["acquisition"])
def test_top(module, part):
    run_module("acquisition", module, part=(part, ACQUISITION_PARTS[part]))
