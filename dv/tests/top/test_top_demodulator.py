"""Top-level cocotb modules of the demodulator group, and one of them from other initial states."""

import pytest

from top_groups import GROUPS, INITIAL_STATE_SEEDS, SEEDED_GROUP, SEEDED_MODULE, run_module


@pytest.mark.parametrize("module", GROUPS["demodulator"])
def test_top(module):
    run_module("demodulator", module)


@pytest.mark.parametrize("seed", INITIAL_STATE_SEEDS)
def test_top_initial_state(seed):
    run_module(SEEDED_GROUP, SEEDED_MODULE, seed=seed)
