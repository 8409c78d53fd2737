"""Tracking loop against the Python model of the specification: states, stale
estimates, lock, the three losses of lock, write-backs, the PI arithmetic and
RESULT 2, bursts of estimates and reset."""

import os
import random

import cocotb

from tracking_bench import CHANNELS, QUIET, Harness, LoopBench
from tracking_model import (
    STATE_ACQUIRE,
    STATE_HOST,
    STATE_LOCKED,
    STATE_TRACK,
    TAG_FIELDS,
    ChannelSettings,
    pack,
)


def seed_of(name):
    return int(os.environ.get("RANDOM_SEED_BASE", "1")) * 1000 + sum(map(ord, name))


def small_delta(generator, spacing_fraction):
    """A residual offset in delta_f units (17 fraction bits) up to the given fraction."""
    limit = int(spacing_fraction * (1 << 17))
    return generator.randint(-limit, limit)


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_states_and_write_back(dut):
    """Host-tuned, acquiring and tracking by applies and write-backs, and ignored write-backs."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    await bench.quiet(4)
    bench.check("after reset")
    # Write-back to a host-tuned channel does nothing
    await bench.cycle(write_back=(3, 0x1234))
    await bench.quiet()
    bench.check("write-back while host-tuned")
    # Enabled in host mode, then automatic
    await bench.cycle(applies=[(3, 1, 0)])
    await bench.quiet(4)
    bench.check("host mode")
    await bench.cycle(applies=[(3, 1, 1)])
    await bench.quiet(4)
    bench.check("automatic")
    assert bench.model.state[3] == STATE_ACQUIRE
    # A commit that keeps automatic mode leaves the state
    await bench.cycle(write_back=(3, 0x01000000))
    await bench.quiet()
    await bench.cycle(applies=[(3, 1, 1)])
    await bench.quiet()
    bench.check("tracking after a keeping commit")
    assert bench.model.state[3] == STATE_TRACK
    # Mode 0 returns to host-tuned, disable too
    await bench.cycle(applies=[(3, 1, 0)])
    await bench.quiet(4)
    bench.check("back to host")
    await bench.cycle(applies=[(3, 1, 1)])
    await bench.quiet(4)
    await bench.cycle(applies=[(3, 0, 1)])
    await bench.quiet(4)
    bench.check("disabled")
    assert bench.model.state[3] == STATE_HOST


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_write_back_meets_apply(dut):
    """A write-back in the cycle of an apply of the same channel is dropped."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    await bench.cycle(applies=[(6, 1, 1)])
    await bench.quiet(4)

    def both():
        dut.apply_valid.value = 1
        dut.apply_channel.value = 6
        dut.acquired_valid.value = 1
        dut.acquired_channel.value = 6
        dut.acquired_frequency.value = 0x0ABCDEF0

    await harness.step(both)
    await bench.quiet()
    bench.model.generation[6] = (bench.model.generation[6] + 1) & 3
    harness.generation[6] = bench.model.generation[6]
    bench.check("write-back with apply")
    assert bench.model.state[6] == STATE_ACQUIRE
    # Another channel's apply does not stop it
    await bench.cycle(applies=[(7, 1, 0)], write_back=(6, 0x0ABCDEF0))
    await bench.quiet()
    bench.check("write-back with another channel's apply")
    assert bench.model.state[6] == STATE_TRACK


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_disable_at_write_back(dut):
    """Disables accepted from 4 cycles before to 4 cycles after a write-back of their channel,
    with the apply 2 cycles after each acceptance. A disable aborts the attempt from its
    acceptance on, so the write-back is taken only when the acceptance comes later, and a
    disable of another channel never stops it."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    monitor = bench.monitor
    channel = 9
    cases = [(offset, channel) for offset in range(-4, 5)] + [(0, 2), (-1, 2)]
    for index, (offset, disabled) in enumerate(cases):
        for target in sorted({channel, disabled}):
            await bench.cycle(applies=[(target, 0, 0)])
            await bench.cycle(applies=[(target, 1, 1)])
        await bench.quiet(4)
        assert bench.model.state[channel] == STATE_ACQUIRE
        frequency = 0x02000000 + 0x10000 * index
        back = harness.cycle + 4
        accept = back + offset
        taken = accept > back or disabled != channel
        label = f"disable of channel {disabled} accepted {offset:+d} cycles from the write-back"

        for _ in range(13):
            now = harness.cycle + 1
            applies = [(disabled, 0, 1)] if now == accept + 2 else []
            for apply in applies:
                bench.model_apply(*apply)
            write_back = (channel, frequency) if now == back else None
            if write_back is not None and taken:
                bench.model.write_back(*write_back)
            await bench.step(applies, write_back, disable=disabled if now == accept else None)

            # The state seen in each cycle, from the rule alone
            if disabled == channel and now >= accept + 2:
                expected = STATE_HOST
            elif taken and now > back:
                expected = STATE_TRACK
            else:
                expected = STATE_ACQUIRE
            seen = monitor.states()[channel]
            assert seen == expected, f"{label}: state {seen} in cycle {now - back:+d}, expected {expected}"
        await bench.quiet()
        bench.check(label)
        writes = [write for write in monitor.nco_writes if write[0] == channel and write[1] == frequency]
        assert len(writes) == int(taken), f"{label}: {len(writes)} write-backs taken"


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_stale_estimates(dut):
    """Generation first, then epoch, then the silent drop outside tracking."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    generator = random.Random(seed_of("stale"))
    await bench.enter_tracking(2, 0x00800000)
    await bench.cycle(applies=[(9, 1, 1)])
    await bench.quiet()
    model = bench.model
    cases = [
        dict(channel=2, generation=(model.generation[2] + 1) & 3, epoch=(model.epoch[2] + 5) & 0xF),
        dict(channel=2, generation=(model.generation[2] + 2) & 3),
        dict(channel=2, epoch=(model.epoch[2] - 1) & 0xF),
        dict(channel=9),
        dict(channel=11),
        dict(channel=2),
    ]
    outcomes = []
    for case in cases:
        case.update(frequency=0x00800000, delta=small_delta(generator, 0.01))
        outcomes += await bench.cycle(estimate=case)
        await bench.quiet()
    assert outcomes == ["stale_generation", "stale_generation", "stale_epoch", "dropped",
                        "dropped", "update"], outcomes
    bench.check("stale estimates")


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_lock_after_lock_count(dut):
    """LOCK_COUNT consecutive small errors lock, a medium one restarts the count, 0 acts as 1."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    settings = ChannelSettings(kp=0x2000, ki=0x0400, lock_count=3, loss_count=4,
                               small=0x0400, large=0x8000)
    await bench.enter_tracking(4, 0x02000000, settings)
    await bench.enter_tracking(8, 0x03000000, ChannelSettings(lock_count=0, small=0x0400))
    model = bench.model
    # Small is under 1/64 spacing, medium between small and large
    pattern = [0.005, 0.005, 0.1, 0.005, 0.005, 0.004, 0.003]
    expected_states = [STATE_TRACK, STATE_TRACK, STATE_TRACK, STATE_TRACK, STATE_TRACK,
                       STATE_LOCKED, STATE_LOCKED]
    for offset, state in zip(pattern, expected_states):
        delta = int(offset * (1 << 17))
        await bench.cycle(estimate=dict(channel=4, frequency=model.output[4], delta=delta))
        await bench.quiet()
        bench.check(f"lock count, offset {offset}")
        assert model.state[4] == state
    # The loop answers an estimate at an idle loop ten cycles after it arrives
    await bench.cycle(estimate=dict(channel=8, frequency=model.output[8], delta=100))
    arrival = harness.cycle
    writes = len(bench.monitor.result_writes)
    while len(bench.monitor.result_writes) == writes and harness.cycle < arrival + 20:
        await bench.cycle()
    assert harness.cycle - arrival == 10, f"update after {harness.cycle - arrival} cycles"
    await bench.quiet()
    bench.check("lock count 0")
    assert model.state[8] == STATE_LOCKED
    # Medium errors keep the lock
    await bench.cycle(estimate=dict(channel=4, frequency=model.output[4], delta=int(0.2 * (1 << 17))))
    await bench.quiet()
    bench.check("medium error while locked")
    assert model.state[4] == STATE_LOCKED


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_loss_of_lock(dut):
    """Neighbor above, every peak under the floor, and LOSS_COUNT large errors."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    base = ChannelSettings(kp=0x3000, ki=0x0200, lock_count=1, loss_count=3,
                           small=0x0800, large=0x2000, floor=0x0100)
    # Neighbor above, from locked
    await bench.enter_tracking(1, 0x10000000, base)
    await bench.cycle(estimate=dict(channel=1, frequency=model.output[1], delta=50))
    await bench.quiet()
    assert model.state[1] == STATE_LOCKED
    await bench.cycle(estimate=dict(channel=1, frequency=model.output[1], delta=50, neighbor_above=1))
    await bench.quiet()
    bench.check("neighbor above")
    assert model.state[1] == STATE_ACQUIRE and model.lock_loss == [1]
    # Floor: 16 x FLOOR is 4096, one under it loses, at it keeps
    await bench.enter_tracking(2, 0x20000000, base)
    await bench.cycle(estimate=dict(channel=2, frequency=model.output[2], delta=-70, peak_max=4096))
    await bench.quiet()
    assert model.state[2] == STATE_LOCKED
    await bench.cycle(estimate=dict(channel=2, frequency=model.output[2], delta=-70, peak_max=4095))
    await bench.quiet()
    bench.check("floor")
    assert model.state[2] == STATE_ACQUIRE
    # Large errors: two, a medium one, then three in a row
    await bench.enter_tracking(3, 0x30000000, base)
    offsets = [0.3, 0.3, 0.05, 0.3, -0.3, 0.4]
    for offset in offsets:
        await bench.cycle(estimate=dict(channel=3, frequency=model.output[3],
                                        delta=int(offset * (1 << 17))))
        await bench.quiet()
        bench.check(f"large error {offset}")
    assert model.state[3] == STATE_ACQUIRE and model.lock_loss == [1, 2, 3]
    # LOSS_COUNT 0 acts as 1, and the estimates after a loss are stale by epoch
    await bench.enter_tracking(5, 0x05000000, ChannelSettings(loss_count=0, large=0x1000))
    old_epoch = model.epoch[5]
    await bench.cycle(estimate=dict(channel=5, frequency=model.output[5], delta=int(0.2 * (1 << 17))))
    await bench.quiet()
    await bench.cycle(estimate=dict(channel=5, frequency=model.output[5], delta=0, epoch=old_epoch))
    await bench.quiet()
    bench.check("loss count 0")
    assert model.lock_loss == [1, 2, 3, 5] and model.stale_epoch == [5]
    # An empty estimate keeps the loop when the floor is 0, and loses it otherwise
    await bench.enter_tracking(6, 0x06000000, ChannelSettings(floor=0))
    await bench.cycle(estimate=dict(channel=6, frequency=model.output[6], delta=5000, empty=1,
                                    peak_max=0))
    await bench.quiet()
    bench.check("empty without floor")
    assert model.state[6] == STATE_TRACK
    await bench.enter_tracking(7, 0x07000000, ChannelSettings(floor=1))
    await bench.cycle(estimate=dict(channel=7, frequency=model.output[7], delta=5000, empty=1,
                                    peak_max=0))
    await bench.quiet()
    bench.check("empty with floor")
    assert model.state[7] == STATE_ACQUIRE


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_write_back_while_tracking(dut):
    """A write-back to a tracking or locked channel restarts its loop at the new frequency."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    generator = random.Random(seed_of("rewrite"))
    await bench.enter_tracking(12, 0x0C000000, ChannelSettings(lock_count=2))
    for _ in range(3):
        await bench.cycle(estimate=dict(channel=12, frequency=model.output[12],
                                        delta=small_delta(generator, 0.002)))
        await bench.quiet()
    assert model.state[12] == STATE_LOCKED
    await bench.cycle(write_back=(12, 0x0CC00000))
    await bench.quiet()
    bench.check("write-back while locked")
    assert model.state[12] == STATE_TRACK and model.output[12] == 0x0CC00000
    await bench.cycle(estimate=dict(channel=12, frequency=0x0CC00000, delta=1000))
    await bench.quiet()
    await bench.cycle(write_back=(12, 0x0DD00000))
    await bench.quiet()
    await bench.cycle(estimate=dict(channel=12, frequency=0x0DD00000, delta=-3000))
    await bench.quiet()
    bench.check("write-back while tracking")


@cocotb.test(timeout_time=4, timeout_unit="ms")  # cycle watchdog
async def test_random_loop(dut):
    """Random gains, limits, sizes and errors on every channel, spaced and in bursts."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    generator = random.Random(seed_of("random"))
    for channel in range(CHANNELS):
        settings = ChannelSettings(
            kp=generator.getrandbits(16), ki=generator.getrandbits(16),
            lock_count=generator.choice([0, 1, 2, 3, 4, 8, 15]), loss_count=generator.randint(0, 6),
            small=generator.randint(0, 0x2000), large=generator.randint(0x1000, 0x9000),
            floor=generator.choice([0, 0, 0x40]),
        )
        await bench.enter_tracking(channel, generator.getrandbits(32), settings)
    sizes = [generator.randint(0, 3) for _ in range(CHANNELS)]

    def random_estimate(channel, epoch):
        # Records carry the frequency in use when they started, a few updates old
        frequency = model.output[channel]
        if generator.random() < 0.3:
            frequency = (frequency + generator.randint(-(1 << 20), 1 << 20)) & 0xFFFFFFFF
        if generator.random() < 0.05:
            frequency = generator.getrandbits(32)
        spread = generator.choice([0.002, 0.002, 0.002, 0.02, 0.2, 0.6, 4.0])
        delta = max(-(1 << 19), min((1 << 19) - 1, small_delta(generator, spread)))
        return dict(
            channel=channel, frequency=frequency, delta=delta, size=sizes[channel],
            epoch=epoch, neighbor_above=int(generator.random() < 0.03),
            peak_max=generator.choice([1 << 22, 5000, 1023, 1 << 10]),
        )

    for step in range(300):
        channel = generator.randrange(CHANNELS)
        choice = generator.random()
        if model.state[channel] == STATE_ACQUIRE and choice < 0.5:
            await bench.cycle(write_back=(channel, generator.getrandbits(32)))
            await bench.quiet()
        elif choice < 0.03:
            await bench.cycle(applies=[(channel, 1, generator.choice([0, 1, 1]))])
            await bench.quiet()
        elif choice < 0.8:
            await bench.cycle(estimate=random_estimate(channel, model.epoch[channel]))
            await bench.quiet(generator.randint(QUIET, 2 * QUIET))
        else:
            # A burst of records that all left before any of their estimates
            epochs = list(model.epoch)
            for _ in range(generator.randint(2, 5)):
                channel = generator.randrange(4)
                await bench.cycle(estimate=random_estimate(channel, epochs[channel]))
            await bench.quiet(60)
        if step % 25 == 24:
            bench.check(f"random step {step}")
    await bench.quiet()
    bench.check("random end")
    dut._log.info(
        f"{len(model.result_writes)} updates, {len(model.locks)} locks, {len(model.lock_loss)} "
        f"losses, {len(model.stale_epoch)} stale by epoch, {model.saturated} saturated RESULT 2"
    )
    assert model.locks and model.lock_loss and model.stale_epoch and model.saturated, (
        "the random run missed a case"
    )


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_burst(dut):
    """Five estimates in five cycles: one in the datapath, four queued, a loss among them."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    generator = random.Random(seed_of("burst"))
    for channel in (0, 1, 2):
        await bench.enter_tracking(channel, 0x01000000 * (channel + 1),
                                   ChannelSettings(lock_count=2, loss_count=2))
    for round_index in range(8):
        for channel in (0, 1, 2):
            if model.state[channel] == STATE_ACQUIRE:
                await bench.cycle(write_back=(channel, generator.getrandbits(32)))
                await bench.quiet()
        epochs = list(model.epoch)
        channels = [generator.choice([0, 1, 2]) for _ in range(5)]
        for channel in channels:
            offset = generator.choice([0.001, 0.001, 0.1, 0.3])
            await bench.cycle(estimate=dict(
                channel=channel, frequency=model.output[channel],
                delta=int(offset * (1 << 17)), neighbor_above=int(generator.random() < 0.15),
                epoch=epochs[channel],
            ))
        await bench.quiet(60)
        bench.check(f"burst {round_index} on {channels}")
    # A loss followed at once by two more estimates of the same channel
    channel = 1
    if model.state[channel] == STATE_ACQUIRE:
        await bench.cycle(write_back=(channel, 0x01100000))
        await bench.quiet()
    epoch = model.epoch[channel]
    await bench.cycle(estimate=dict(channel=channel, frequency=model.output[channel], delta=0,
                                    neighbor_above=1, epoch=epoch))
    await bench.cycle(estimate=dict(channel=channel, frequency=model.output[channel], delta=0,
                                    epoch=epoch))
    await bench.cycle(estimate=dict(channel=0, frequency=model.output[0], delta=10))
    await bench.cycle(estimate=dict(channel=channel, frequency=model.output[channel], delta=0,
                                    epoch=epoch))
    await bench.quiet(60)
    bench.check("loss then queued estimates")
    assert model.stale_epoch[-2:] == [1, 1]


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_same_cycle_order(dut):
    """A write-back comes before an estimate of its channel in the same cycle, and a raise
    still on its way to the derotator already makes an estimate stale."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    await bench.enter_tracking(10, 0x0A000000)
    epoch = model.epoch[10]
    await bench.cycle(write_back=(10, 0x0A100000),
                      estimate=dict(channel=10, frequency=0x0A000000, delta=10, epoch=epoch))
    await bench.cycle(estimate=dict(channel=10, frequency=0x0A000000, delta=10, epoch=epoch))
    # The second estimate waits for the first one's decision
    await bench.quiet(2 * QUIET)
    bench.check("write-back and estimate")
    assert model.stale_epoch == [10, 10]
    await bench.cycle(estimate=dict(channel=10, frequency=0x0A100000, delta=10))
    await bench.quiet()
    bench.check("estimate after write-back")
    assert len(model.result_writes) == 1


@cocotb.test(timeout_time=2, timeout_unit="ms")  # cycle watchdog
async def test_reset_in_traffic(dut):
    """Reset with estimates queued and in the datapath, then traffic in the first cycle after."""
    harness = Harness(dut)
    await harness.start()
    bench = LoopBench(harness)
    model = bench.model
    for channel in (0, 1):
        await bench.enter_tracking(channel, 0x00400000)
    for channel in (0, 1, 0, 1):
        await bench.cycle(estimate=dict(channel=channel, frequency=model.output[channel], delta=99))
    # Reset: every channel disabled and host-tuned, epochs back to 0 in the derotator
    harness.enable = [0] * CHANNELS
    harness.mode = [0] * CHANNELS
    harness.epoch = [0] * CHANNELS
    bench.raise_at = []
    bench.monitor.pending_raises = []
    model.reset()
    model.epoch = [0] * CHANNELS
    model.generation = list(harness.generation)
    bench.monitor.clear()

    def first_cycle():
        # An estimate and an apply in the first cycle after reset
        harness.enable[0] = 1
        harness.mode[0] = 1
        dut.apply_valid.value = 1
        dut.apply_channel.value = 0
        dut.est_valid.value = 1
        dut.est_source.value = 1
        dut.est_tag.value = pack(TAG_FIELDS, channel=1, generation=model.generation[1])
        harness.write_levels()

    await harness.reset(cycles=2, drive=first_cycle)
    model.apply(0, 1, 1)
    await bench.quiet()
    bench.check("after reset")
    assert model.state[0] == STATE_ACQUIRE and model.state[1] == STATE_HOST
    await bench.cycle(write_back=(0, 0x00500000))
    await bench.quiet()
    await bench.cycle(estimate=dict(channel=0, frequency=0x00500000, delta=-77))
    await bench.quiet()
    bench.check("traffic after reset")
