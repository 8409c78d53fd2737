"""Commit checks, ring accounting and the token bucket across an apply in the block model."""

import pytest

from model import mcf_model as mm

TRACKING_MARK = 1 | (mm.TYPE_TRACKING << 1)

# Ring sizes worked out by hand from the ring formula (DEPTH 128, no prefix, RATE 4096)
RING_2048 = 18
RING_1024 = 14


def config(**fields):
    settings = dict(enable=True, size=0, rate=4096, depth=128)
    settings.update(fields)
    return mm.ChannelConfig(**settings)


def full_memory_model():
    """Sixteen 2,048-point channels at 30.72 Msps, 288 of the 320 granules."""
    model = mm.Model()
    for channel in range(16):
        assert model.commit(channel, config(size=3), 0) == mm.REASON_NONE
    return model


# Rings of pending commits
def test_ring_sizes_of_the_cases():
    assert config(size=3).granules() == RING_2048
    assert config(size=2).granules() == RING_1024


def test_pending_resizes_take_their_new_rings():
    model = full_memory_model()
    assert model.free_granules() == 320 - 16 * RING_2048
    for channel in range(2):
        assert model.commit(channel, config(size=2), 0) == mm.REASON_NONE
        assert model.channels[channel].pending is not None
    assert model.free_granules() == 320 - 16 * RING_2048 - 2 * RING_1024

    # 4 granules left, although the active rings alone would leave 32
    assert model.check(2, config(size=2)) == mm.REASON_MEMORY
    assert model.commit(2, config(size=2), 0) == mm.REASON_MEMORY
    assert model.channels[2].pending is None


def test_pending_commit_of_the_same_ring_size_takes_nothing():
    model = full_memory_model()
    for channel in range(8):
        assert model.commit(channel, config(size=3, order=channel % 5), 0) == mm.REASON_NONE
    assert model.free_granules() == 320 - 16 * RING_2048


def test_disable_returns_a_pending_ring():
    model = full_memory_model()
    for channel in range(2):
        model.commit(channel, config(size=2), 0)
    assert model.commit(1, config(enable=False), 0) == mm.REASON_NONE
    assert model.free_granules() == 320 - 15 * RING_2048 - RING_1024
    assert model.check(2, config(size=2)) == mm.REASON_NONE


def send_symbol(model, channel, cycle, kind=mm.TYPE_DATA, points=256):
    """One unpoliced symbol of small nonzero samples, a beat every 4 cycles; returns the next cycle."""
    model.channels[channel].police = False
    word = mm.pack_samples([100 + 100j] * 2)[0]
    for beat in range(points // 2):
        model.beat(cycle, channel, word, 1 | (kind << 1) if beat == 0 else 0)
        cycle += 4
    return cycle


def test_old_ring_counts_until_its_last_record_leaves():
    model = full_memory_model()
    small = config(size=0).granules()
    cycle = send_symbol(model, 0, 10, points=2048)
    assert model.commit(0, config(size=0), cycle) == mm.REASON_NONE
    assert model.free_granules() == 320 - 16 * RING_2048 - small

    # The tracking mark applies the resize while the 2,048-point record still waits
    send_symbol(model, 0, cycle + 8, kind=mm.TYPE_TRACKING)
    assert model.channels[0].active.size == 0
    assert len(model.channels[0].expected) == 2
    assert model.free_granules() == 320 - 16 * RING_2048 - small

    model.channels[0].expected.popleft()
    assert model.free_granules() == 320 - 15 * RING_2048 - small


def resized_behind_a_long_record():
    """Channel 0 resized from 2,048 to 256 points at a tracking mark, with its last 2,048-point
    symbol still unread in the old ring, and channel 1 resized to 1,024 points. Returns the
    model and the first cycle in which the old ring's last read can be complete."""
    model = full_memory_model()
    cycle = send_symbol(model, 0, 10, points=2048)
    assert model.commit(0, config(size=0), cycle) == mm.REASON_NONE
    send_symbol(model, 0, cycle + 8, kind=mm.TYPE_TRACKING)
    assert model.commit(1, config(size=2), cycle + 600) == mm.REASON_NONE
    old = model.channels[0].expected[0]
    assert old.points == 2048 and model.channels[0].ring_state(old.ring) == mm.RING_DRAINING
    return model, old.earliest_read


def test_old_ring_returns_at_its_last_read():
    model, read = resized_behind_a_long_record()
    small = config(size=0).granules()
    held = 320 - 15 * RING_2048 - small - RING_1024
    assert model.free_granules() == held - RING_2048

    # Channel 2 needs 14 granules, 13 are free while the old ring drains and 31 after
    assert model.check_outcomes(2, config(size=2), read - 1) == {mm.REASON_MEMORY}
    assert model.check_outcomes(2, config(size=2), read) == {mm.REASON_MEMORY, mm.REASON_NONE}
    assert model.free_granule_bounds(read - 1) == (held - RING_2048, held - RING_2048)
    assert model.free_granule_bounds(read) == (held - RING_2048, held)

    # Read, but the record has not left yet
    model.read_through(0, 0)
    assert len(model.channels[0].expected) == 2
    assert model.check(2, config(size=2)) == mm.REASON_NONE
    assert model.check_outcomes(2, config(size=2), read + 1) == {mm.REASON_NONE}
    assert model.free_granules() == held


def test_commit_in_the_open_read_window_follows_the_block():
    model, read = resized_behind_a_long_record()
    free = model.free_granule_bounds(read + 50)[1]
    assert model.commit(2, config(size=2), read + 50, seen=mm.REASON_NONE) == mm.REASON_NONE
    assert model.channels[2].pending is not None
    assert model.free_granule_bounds(read + 50)[1] == free - RING_1024

    # Before the earliest read the block must still find the ring held
    model, read = resized_behind_a_long_record()
    assert model.commit(2, config(size=2), read - 1, seen=mm.REASON_NONE) == mm.REASON_MEMORY
    assert model.channels[2].pending is None


def test_own_ring_drains_until_its_last_read():
    model, read = resized_behind_a_long_record()
    wider = config(size=1)
    assert model.check_outcomes(0, wider, read - 1) == {mm.REASON_DRAINING}
    assert model.check_outcomes(0, wider, read) == {mm.REASON_DRAINING, mm.REASON_NONE}
    assert model.channels[0].own_ring_state(read) == mm.RING_OPEN

    # A commit of the same ring size needs no new ring, so the old one does not matter
    assert model.check_outcomes(0, config(size=0, order=2), read - 1) == {mm.REASON_NONE}

    model.read_through(0, 0)
    assert model.channels[0].own_ring_state(read - 1) == mm.RING_DRAINED
    assert model.check_outcomes(0, wider, read - 1) == {mm.REASON_NONE}


def test_reads_come_in_order():
    model = mm.Model()
    model.commit(0, config(size=0), 0)
    cycle = send_symbol(model, 0, 10)
    send_symbol(model, 0, cycle)
    model.read_through(0, 1)
    assert all(record.read for record in model.channels[0].expected)
    with pytest.raises(ValueError):
        model.read_through(0, 2)


def test_disabled_channel_keeps_its_ring_until_read():
    model = full_memory_model()
    send_symbol(model, 3, 10, points=2048)
    assert model.commit(3, config(enable=False), 9000) == mm.REASON_NONE
    assert model.free_granules() == 320 - 16 * RING_2048
    assert model.channels[3].own_ring_state(9000) == mm.RING_OPEN
    assert model.check_outcomes(3, config(size=3), 9000) == {mm.REASON_DRAINING, mm.REASON_NONE}
    model.read_through(3, 0)
    assert model.free_granules() == 320 - 15 * RING_2048
    assert model.check_outcomes(3, config(size=3), 9000) == {mm.REASON_NONE}


def test_total_rate_counts_pending_increases():
    model = mm.Model()
    model.commit(0, config(rate=8192), 0)
    model.commit(1, config(rate=4096), 0)
    model.commit(1, config(rate=12288), 0)
    assert model.total_rate() == 8192 + 12288


# Rates of pending commits
def test_rate_counts_the_larger_of_active_and_pending():
    model = mm.Model()
    for channel in range(4):
        assert model.commit(channel, config(rate=12288), 0) == mm.REASON_NONE
    assert model.check(4, config(rate=16384)) == mm.REASON_NONE
    assert model.check(4, config(rate=16385)) == mm.REASON_RANGE

    # A pending increase counts at once
    assert model.commit(0, config(rate=16384), 0) == mm.REASON_NONE
    assert model.check(4, config(rate=12288)) == mm.REASON_NONE
    assert model.check(4, config(rate=12289)) == mm.REASON_RATE

    # A pending decrease counts only from its apply
    assert model.commit(1, config(rate=4096), 0) == mm.REASON_NONE
    assert model.check(4, config(rate=12289)) == mm.REASON_RATE
    send_symbol(model, 1, 10, kind=mm.TYPE_TRACKING)
    assert model.channels[1].active.rate == 4096
    assert model.check(4, config(rate=16384)) == mm.REASON_NONE
    assert model.check(5, config(rate=4096)) == mm.REASON_NONE


# Loop gains
def gains(kp, ki):
    return kp | (ki << 16)


@pytest.mark.parametrize(
    "kp, ki, reason",
    [
        (0x2000, 0x8000, mm.REASON_NONE),
        (0x2000, 0x0000, mm.REASON_GAINS),
        (0x0000, 0x0000, mm.REASON_GAINS),
        (0x0000, 0x0001, mm.REASON_NONE),
        (0x8000, 0xFFFF, mm.REASON_NONE),
        (0x8001, 0xFFFE, mm.REASON_GAINS),
        (0x8001, 0xFFFD, mm.REASON_NONE),
        (0xFFFF, 0x0001, mm.REASON_NONE),
        (0xFFFF, 0x0002, mm.REASON_GAINS),
        (0xFFFF, 0xFFFF, mm.REASON_GAINS),
    ],
)
def test_gains_region_edges(kp, ki, reason):
    model = mm.Model()
    assert model.check(0, config(mode=1, gains=gains(kp, ki))) == reason
    assert model.check(0, config(mode=0, gains=gains(kp, ki))) == mm.REASON_NONE


def test_gains_in_the_order_of_checks():
    unstable = gains(0x2000, 0)
    model = mm.Model()
    for channel in range(4):
        assert model.commit(channel, config(rate=16384), 0) == mm.REASON_NONE
    assert model.commit(0, config(rate=8192), 0) == mm.REASON_NONE

    # RANGE first, then GAINS ahead of PENDING, RATE, DRAINING and MEMORY
    assert model.check(0, config(mode=1, gains=unstable, order=5)) == mm.REASON_RANGE
    assert model.check(0, config(mode=1, gains=unstable, rate=8192)) == mm.REASON_GAINS
    assert model.check(0, config(mode=0, gains=unstable, rate=8192)) == mm.REASON_PENDING
    assert model.check(5, config(mode=1, gains=unstable, rate=4096)) == mm.REASON_GAINS
    assert model.check(5, config(mode=0, gains=unstable, rate=4096)) == mm.REASON_RATE
    assert model.check(1, config(mode=1, gains=unstable, size=1), draining=True) == mm.REASON_GAINS
    assert model.check(1, config(mode=0, size=1), draining=True) == mm.REASON_DRAINING

    # A disabling commit skips every check
    assert model.check(2, config(enable=False, mode=1, gains=unstable)) == mm.REASON_NONE


def test_gains_rejection_keeps_everything():
    model = mm.Model()
    assert model.commit(0, config(mode=1, gains=gains(0x2000, 0)), 0) == mm.REASON_GAINS
    assert not model.channels[0].active.enable
    assert model.free_granules() == 320


def test_gains_ahead_of_memory():
    model = full_memory_model()
    model.commit(0, config(size=2), 0)
    model.commit(1, config(size=2), 0)
    assert model.check(2, config(size=2, mode=1, gains=gains(0x2000, 0))) == mm.REASON_GAINS
    assert model.check(2, config(size=2, mode=1)) == mm.REASON_MEMORY


# Token bucket across an apply
def bucket_drops(beats, before, after, apply_cycle, misreading=None, mark_gain="old"):
    """Beats without two tokens, counted one cycle at a time from a full bucket at cycle 0.
    before and after are (RATE, DEPTH) around the apply at apply_cycle, and mark_gain says at
    which rate the apply cycle itself gains. The misreadings accrue the whole gap before the
    apply at the new rate ("whole gap"), or keep the count above the new DEPTH ("no limit")."""
    rate, depth = before
    tokens = depth << 16
    drops = 0
    cycle = 0
    last_beat = 0
    for beat_cycle in beats:
        if misreading == "whole gap" and beat_cycle == apply_cycle:
            rate, depth = after
            tokens = min(depth << 16, tokens + rate * (beat_cycle - last_beat))
            cycle = beat_cycle
        while cycle < beat_cycle:
            cycle += 1
            if cycle == apply_cycle:
                if mark_gain == "old":
                    tokens = min(depth << 16, tokens + rate)
                rate, depth = after
                if misreading != "no limit":
                    tokens = min(depth << 16, tokens)
                if mark_gain == "new":
                    tokens = min(depth << 16, tokens + rate)
            else:
                tokens = min(depth << 16, tokens + rate)
        if tokens >= 2 << 16:
            tokens -= 2 << 16
        else:
            drops += 1
        last_beat = beat_cycle
    return drops


def model_drops(before, after, first_beats, mark_cycle, later_beats):
    """Enable at cycle 0 with before, idle beats at first_beats, a commit of after, then a
    tracking mark at mark_cycle that applies it and beats at later_beats; DROP_POLICED."""
    model = mm.Model()
    model.commit(0, config(rate=before[0], depth=before[1]), 0)
    for cycle in first_beats:
        model.beat(cycle, 0, 0, 0)
    assert model.commit(0, config(rate=after[0], depth=after[1], order=1), first_beats[-1]) == mm.REASON_NONE
    model.beat(mark_cycle, 0, 0, TRACKING_MARK)
    for cycle in later_beats:
        model.beat(cycle, 0, 0, 0)
    assert model.channels[0].active.rate == after[0]
    return model.channels[0].counters[mm.DROP_POLICED]


# (before, after, beats before the mark, mark, beats after it, misreading it must tell apart)
BUCKET_CASES = {
    "rate increase after a quiet gap": ((1024, 2), (16384, 4), [1], 100, [104, 106, 111], "whole gap"),
    "depth increase keeps the count": (
        (16384, 2), (16384, 128), [1], 5000, [5002, 5003, 5004, 5005, 5006, 5007, 5012], "whole gap"),
    "depth decrease limits the count": ((16384, 128), (1024, 4), [1], 3000, [3004, 3005, 3010], "no limit"),
    "rate decrease after a long gap": ((16384, 6), (1024, 6), [1, 2, 3], 40, [42, 43, 44, 200], "whole gap"),
}


@pytest.mark.parametrize("case", BUCKET_CASES)
def test_bucket_across_an_apply(case):
    before, after, first, mark, later, misreading = BUCKET_CASES[case]
    beats = list(first) + [mark] + list(later)
    reference = bucket_drops(beats, before, after, mark)

    # The case must not hang on the rate of the apply cycle itself
    assert bucket_drops(beats, before, after, mark, mark_gain="new") == reference
    assert bucket_drops(beats, before, after, mark, misreading) != reference
    assert model_drops(before, after, first, mark, later) == reference
