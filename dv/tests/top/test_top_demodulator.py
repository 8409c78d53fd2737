"""Top-level cocotb modules of the demodulator group, and one of them from other initial states."""

import pytest

from top_groups import GROUPS, INITIAL_STATE_SEEDS, SEEDED_GROUP, SEEDED_MODULE, build_group, run_module, run_seeded

# From these initial states a checker fires at time 0, before the first reset: the magnitude
# checker with seed 5 and the FFT stage checker with seed 23. The checkers that wait for a
# reset are not in this tree yet. The simulator then stops with an error (RuntimeError from
# the runner), and strict marking makes a pass fail, so the marks go when those checkers come.
CHECKERS_BEFORE_RESET = {
    5: "mcf_magnitude_checker fires at time 0, before the first reset",
    23: "mcf_fft_stage_checker fires at time 0, before the first reset",
}


@pytest.mark.parametrize("module", GROUPS["demodulator"])
def test_top(module):
    run_module("demodulator", module)


# The seeded runs share the group's build, so they stay in this file and on its worker
@pytest.fixture(scope="module")
def seeded_build():
    return build_group(SEEDED_GROUP)


@pytest.mark.parametrize(
    "seed",
    [
        pytest.param(seed, marks=pytest.mark.xfail(reason=CHECKERS_BEFORE_RESET[seed], raises=RuntimeError, strict=True))
        if seed in CHECKERS_BEFORE_RESET
        else seed
        for seed in INITIAL_STATE_SEEDS
    ],
)
def test_top_initial_state(seeded_build, seed):
    run_seeded(seeded_build, SEEDED_GROUP, SEEDED_MODULE, seed)
