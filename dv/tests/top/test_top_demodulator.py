"""Top-level cocotb modules of the demodulator group, and one of them from other initial states."""

import pytest

from top_groups import GROUPS, INITIAL_STATE_SEEDS, SEEDED_GROUP, SEEDED_MODULE, build_group, run_module, run_seeded


@pytest.mark.parametrize("module", GROUPS["demodulator"])
def test_top(module):
    run_module("demodulator", module)


# The seeded runs share the group's build, so they stay in this file and on its worker
@pytest.fixture(scope="module")
def seeded_build():
    return build_group(SEEDED_GROUP)


@pytest.mark.parametrize("seed", INITIAL_STATE_SEEDS)
def test_top_initial_state(seeded_build, seed):
    run_seeded(seeded_build, SEEDED_GROUP, SEEDED_MODULE, seed)
