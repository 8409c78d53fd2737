"""The tracking model's decision of stale estimates."""

import pytest

from model import mcf_tracking_model as tm


@pytest.mark.parametrize("applies", [1, 3, 4, 5, 8, 16, 17])
def test_every_apply_makes_older_records_stale(applies):
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)
    record = (state.generation, state.epoch)
    for _ in range(applies):
        state.apply(True, 1)
    assert state.estimate_verdict(*record) == "stale_generation"
    assert state.estimate_verdict(state.generation, state.epoch) == "use"
    assert state.counters == {"STALE_GENERATION": 1}


@pytest.mark.parametrize("toggles", [2, 4, 16, 32])
def test_mode_toggles_raise_both_and_generation_decides(toggles):
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)
    record = (state.generation, state.epoch)
    for toggle in range(toggles):
        state.apply(True, toggle % 2)
    assert state.epoch - record[1] == toggles
    assert state.state == tm.STATE_ACQUIRING
    assert state.estimate_verdict(*record) == "stale_generation"


@pytest.mark.parametrize("raises", [1, 4, 16])
def test_epoch_alone_gives_stale_epoch(raises):
    state = tm.ChannelState(state=tm.STATE_TRACKING, mode=1, enabled=True)
    record = (state.generation, state.epoch)
    for _ in range(raises):
        state.write_back()
    assert state.estimate_verdict(*record) == "stale_epoch"


@pytest.mark.parametrize("mode, raised", [(0, 1), (1, 0)])
def test_disable_raises_the_epoch_on_a_mode_change(mode, raised):
    state = tm.ChannelState(state=tm.STATE_LOCKED, mode=1, enabled=True)
    epoch = state.epoch
    state.apply(False, mode)
    assert state.epoch == epoch + raised and state.state == tm.STATE_HOST
