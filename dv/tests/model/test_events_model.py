"""EVENT bits, irq timing and reset in the block model."""

import pytest

from model import mcf_model as mm
from model import mcf_tracking_model as tm


def config(**fields):
    settings = dict(enable=True, size=0, rate=4096, depth=128)
    settings.update(fields)
    return mm.ChannelConfig(**settings)


# Event timing
def test_commit_accepted_raises_irq_a_plus_four():
    timeline = mm.EventTimeline()
    timeline.enable_write(mm.EVENT_COMMIT_ACCEPTED, 10)
    accepted = 100
    timeline.set_after(2, mm.EVENT_COMMIT_ACCEPTED, accepted)
    assert timeline.event(2, accepted + 2) == 0
    assert timeline.event(2, accepted + 3) == mm.EVENT_COMMIT_ACCEPTED
    assert timeline.irq_status(accepted + 3) == 1 << 2
    assert [timeline.irq(accepted + k) for k in (3, 4)] == [0, 1]

    # A read whose RVALID rises in A + 5 samples A + 3
    assert timeline.read_event(2, accepted + 4) == 0
    assert timeline.read_event(2, accepted + 5) == mm.EVENT_COMMIT_ACCEPTED


def test_clear_drops_irq_one_cycle_after_bvalid():
    timeline = mm.EventTimeline()
    timeline.enable_write(mm.EVENT_ERROR, 1)
    timeline.set_bits(5, mm.EVENT_ERROR, 40)
    timeline.clear_write(5, mm.EVENT_ERROR, 60)
    assert timeline.event(5, 59) == mm.EVENT_ERROR and timeline.event(5, 60) == 0
    assert [timeline.irq(t) for t in (60, 61)] == [1, 0]


def test_set_wins_over_a_clear_in_the_same_cycle():
    timeline = mm.EventTimeline()
    timeline.enable_write(mm.EVENT_LOCKED, 1)
    timeline.set_bits(0, mm.EVENT_LOCKED, 30)
    timeline.set_bits(0, mm.EVENT_LOCKED, 50)
    timeline.clear_write(0, mm.EVENT_LOCKED, 50)
    assert timeline.event(0, 50) == mm.EVENT_LOCKED
    assert timeline.irq(51) == 1

    # One cycle apart the clear comes second and takes the bit
    timeline.clear_write(0, mm.EVENT_LOCKED, 51)
    assert timeline.event(0, 51) == 0 and timeline.irq(52) == 0


def test_enable_gates_irq_and_status_alone():
    timeline = mm.EventTimeline()
    timeline.set_bits(3, mm.EVENT_ACQ_DONE, 20)
    assert timeline.irq_status(30) == 0 and timeline.irq(31) == 0
    assert timeline.event(3, 30) == mm.EVENT_ACQ_DONE

    timeline.enable_write(mm.EVENT_ACQ_DONE, 35)
    assert [timeline.irq(t) for t in (35, 36)] == [0, 1]
    timeline.enable_write(0, 45)
    assert [timeline.irq(t) for t in (45, 46)] == [1, 0]


def test_reset_clears_events_and_holds_irq_low():
    timeline = mm.EventTimeline()
    timeline.enable_write(0x7F, 1)
    timeline.set_bits(1, mm.EVENT_ERROR, 10)
    timeline.reset(100)
    assert timeline.irq(101) == 0 and timeline.irq(102) == 0
    assert timeline.event(1, 101) == 0 and timeline.enable(101) == 0
    with pytest.raises(ValueError):
        timeline.event(1, 100)


# Event bits of the block model
def test_commit_events():
    model = mm.Model()
    assert model.commit(0, config(), 0) == mm.REASON_NONE
    assert model.channels[0].events == mm.EVENT_COMMIT_ACCEPTED
    assert model.commit(1, config(order=5), 0) == mm.REASON_RANGE
    assert model.channels[1].events == mm.EVENT_COMMIT_REJECTED


@pytest.mark.parametrize("index", range(mm.COUNTERS))
def test_error_bit_follows_the_error_counters(index):
    channel = mm.ChannelModel(0)
    channel.count(index)
    named = index not in (mm.SYMBOL_ACCEPTED, mm.RECORD_SENT, mm.ACQ_SUCCESS)
    assert bool(channel.events & mm.EVENT_ERROR) == named


def test_error_bit_of_a_saturated_counter():
    channel = mm.ChannelModel(0)
    channel.counters[mm.DROP_IDLE] = mm.COUNTER_MAX
    channel.count(mm.DROP_IDLE)
    assert channel.counters[mm.DROP_IDLE] == mm.COUNTER_MAX and channel.events & mm.EVENT_ERROR


def test_counter_clear_keeps_the_events():
    model = mm.Model()
    model.beat(5, 0, 0, 0)
    model.clear_counters()
    assert model.channels[0].counters[mm.DROP_DISABLED] == 0
    assert model.channels[0].events == mm.EVENT_ERROR


def test_stale_counts_set_error():
    state = tm.ChannelState(state=tm.STATE_TRACKING, mode=1, enabled=True)
    record = (state.generation, state.epoch)
    state.write_back()
    assert state.estimate_verdict(*record) == "stale_epoch"
    assert state.events & tm.EVENT_ERROR


# Credits and reset
def test_credit_transfer_beyond_the_channels_is_ignored():
    model = mm.Model(num_channels=4)
    model.credit_transfer(7, 3)
    model.credit_transfer(2, 3)
    assert [channel.credits for channel in model.channels] == [0, 0, 3, 0]


def test_reset_returns_every_ring_and_credit():
    model = mm.Model()
    model.commit(0, config(size=3), 0)
    model.credit_transfer(0, 9)
    model.channels[0].police = False
    word = mm.pack_samples([100 + 100j] * 2)[0]
    for beat in range(1024):
        model.beat(10 + beat, 0, word, 1 if beat == 0 else 0)
    model.commit(0, config(enable=False), 2000)
    assert model.free_granules() < mm.TOTAL_GRANULES
    model.reset()
    channel = model.channels[0]
    assert model.free_granules() == mm.TOTAL_GRANULES and model.total_rate() == 0
    assert channel.credits == 0 and channel.events == 0 and not any(channel.counters)
    assert not channel.expected and not channel.active.enable
    model.credit_transfer(0, 2)
    assert channel.credits == 2
