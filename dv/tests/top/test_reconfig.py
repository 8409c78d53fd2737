"""Per-channel reconfiguration under full admitted load: resize, order, rate, mode, disable and
enable, commit rejections, commits at the start mark and latency with reconfigurations running."""

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles

from env import (
    CH_EVENT,
    CH_STATUS,
    REG_FREE_GRANULES,
    REG_TOTAL_RATE,
    STATUS_DRAINING,
    STATUS_ENABLED,
    ChannelSetup,
    TopEnv,
    channel_base,
    cycle_now,
    data_symbol,
    to_samples,
    watchdog,
)
from model import mcf_model as mm
from model import mcf_tracking_model as tm
from tracking_env import (
    FULL_RATE,
    commit_expect,
    commit_mark_sweep,
    read_credit,
    state_of,
    wait_until,
)

CH_ACTIVE_CONFIG = 0x40
CH_ACTIVE_RATE = 0x48
CH_RING = 0x4C


def report(env, faults):
    for text in faults[:40]:
        env.log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


async def finish_into(env, faults, **kwargs):
    try:
        await env.finish(**kwargs)
    except AssertionError as error:
        faults.append(str(error))


def symbols(env, rng, channel, points, count, kind=mm.TYPE_DATA, prefix=0):
    return [
        env.source.send_symbol(channel, data_symbol(rng, points, peak=int(rng.integers(3000, 30000))), kind, prefix)
        for _ in range(count)
    ]


@cocotb.test(**watchdog(300_000))
async def resize_with_last_job_in_fft(dut):
    """Channel 0 goes from 2,048 to 256 points at a tracking start mark that follows its last
    2,048-point symbol back to back, so that job is still in the FFT when the first 256-point
    job is ready. Three 256-point channels at 122.88 Msps fill the admitted rate."""
    env = TopEnv(dut, seed=91)
    rng = np.random.default_rng(91)
    await env.start()
    resized = 0
    others = [1, 2, 3]
    faults = []
    large = ChannelSetup(size=3, order=2, prefix=0, rate=FULL_RATE)
    small = ChannelSetup(size=0, order=3, prefix=0, rate=FULL_RATE)
    await env.configure(resized, large, credits=6)
    env.scoreboard.set_mode(resized, "exact", latency=True)
    await env.set_frequency(resized, int(rng.integers(1, 2**32)))
    for channel, order in zip(others, (0, 1, 4)):
        await env.configure(channel, ChannelSetup(size=0, order=order, rate=FULL_RATE), credits=6)
        env.scoreboard.set_mode(channel, "exact", latency=True)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    if await env.read(REG_TOTAL_RATE) != 65536:
        faults.append(f"TOTAL_RATE {await env.read(REG_TOTAL_RATE)}, expected 65,536")

    last_large = symbols(env, rng, resized, 2048, 3)[-1]
    mark = env.source.send_symbol(resized, data_symbol(rng, 256), mm.TYPE_TRACKING)
    symbols(env, rng, resized, 256, 8)
    for channel in others:
        symbols(env, rng, channel, 256, 40)

    await wait_until(env, lambda: env.model.channels[resized].sent, 20000, 16)
    status = await commit_expect(env, resized, small, mm.REASON_NONE, faults=faults, label="resize")
    if not status & 1:
        faults.append(f"resize not pending after the commit (STATUS {status:#x})")
    old_ring = large.config().granules()
    new_ring = small.config().granules()
    free = await env.read(REG_FREE_GRANULES)
    expected_free = mm.TOTAL_GRANULES - old_ring - new_ring - 3 * ChannelSetup(size=0, rate=FULL_RATE).config().granules()
    if free != expected_free:
        faults.append(f"FREE_GRANULES {free} with the resize pending, expected {expected_free}")

    # At the mark: new ring active, old ring draining behind the last 2,048-point job
    await wait_until(env, lambda: mark.start_cycle is not None, 40000, 8)
    await ClockCycles(dut.clk, 16)
    status = await env.read(channel_base(resized) + CH_STATUS)
    ring = await env.read(channel_base(resized) + CH_RING)
    if status & 1 or ring != new_ring:
        faults.append(f"after the tracking mark STATUS {status:#x}, RING {ring}, expected applied with {new_ring} granules")
    gap = mark.start_cycle - last_large.last_cycle
    dut._log.info(f"first 256-point mark {gap} cycles after the last 2,048-point beat, DRAINING {bool(status & STATUS_DRAINING)}")

    if not await env.drain(timeout_cycles=120000):
        faults.append("records missing")
    await ClockCycles(dut.clk, 200)
    status = await env.read(channel_base(resized) + CH_STATUS)
    if status & STATUS_DRAINING:
        faults.append("DRAINING still set after every old job was read")
    free = await env.read(REG_FREE_GRANULES)
    if free != expected_free + old_ring:
        faults.append(f"FREE_GRANULES {free} after the drain, expected {expected_free + old_ring}")
    sizes = [r.points for r in env.scoreboard.records[resized]]
    if sizes != [2048] * 3 + [256] * 9:
        faults.append(f"record sizes of the resized channel {sizes}")
    await finish_into(env, faults)
    report(env, faults)


@cocotb.test(**watchdog(400_000))
async def changes_and_rejections_under_load(dut):
    """Order, rate and mode changes, a disable and re-enable, and RANGE, PENDING, RATE and
    DRAINING rejections, at the full admitted rate of 65,536. Every commit's reason comes from
    the model, and a rejected one leaves the active configuration as it was."""
    env = TopEnv(dut, seed=92)
    rng = np.random.default_rng(92)
    await env.start()
    faults = []
    bystander, ordered, rated, moded, cycled, filler = 0, 1, 2, 3, 4, 5
    setups = {
        bystander: ChannelSetup(size=0, order=1, rate=FULL_RATE),
        ordered: ChannelSetup(size=1, order=1, prefix=32, rate=8192),
        rated: ChannelSetup(size=0, order=2, rate=FULL_RATE),
        moded: ChannelSetup(size=0, order=1, rate=8192),
        cycled: ChannelSetup(size=0, order=0, rate=8192),
        filler: ChannelSetup(size=0, order=4, prefix=16, rate=8192),
    }
    for channel, setup in setups.items():
        await env.configure(channel, setup, credits=6 if channel != cycled else 2)
        if channel != moded:
            env.scoreboard.set_mode(channel, "exact", latency=channel != cycled)
            await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    env.scoreboard.set_mode(moded, "order")
    env.equalizer.withhold(cycled)
    if await env.read(REG_TOTAL_RATE) != 65536:
        faults.append(f"TOTAL_RATE {await env.read(REG_TOTAL_RATE)}, expected 65,536")

    symbols(env, rng, bystander, 256, 60)
    symbols(env, rng, filler, 256, 28, prefix=16)
    ordered_marks = []
    for _ in range(4):
        symbols(env, rng, ordered, 512, 3, prefix=32)
        ordered_marks += symbols(env, rng, ordered, 512, 1, mm.TYPE_ACQUISITION, prefix=32)
    symbols(env, rng, rated, 256, 12)
    rated_mark = symbols(env, rng, rated, 256, 1, mm.TYPE_TRACKING)[0]
    def moded_group():
        symbols(env, rng, moded, 256, 3)
        noise = rng.normal(size=256) + 1j * rng.normal(size=256)
        return env.source.send_symbol(moded, to_samples(noise, 3000), mm.TYPE_ACQUISITION)

    mode_one_mark = moded_group()
    cycled_first = symbols(env, rng, cycled, 256, 4)

    # Order change pending, a second commit meanwhile, and one out of range
    base = channel_base(ordered)
    before = await env.read(base + CH_ACTIVE_CONFIG)
    await commit_expect(env, ordered, ChannelSetup(size=1, order=3, prefix=32, rate=8192), mm.REASON_NONE, faults=faults, label="order 3")
    await env.write(base + CH_EVENT, 0x7F)
    await commit_expect(env, ordered, ChannelSetup(size=1, order=4, prefix=32, rate=8192), mm.REASON_PENDING, faults=faults, label="second commit")
    await commit_expect(env, ordered, ChannelSetup(size=1, order=5, prefix=32, rate=8192), mm.REASON_RANGE, faults=faults, label="order 5")
    await commit_expect(env, ordered, ChannelSetup(size=1, order=2, prefix=31, rate=8192), mm.REASON_RANGE, faults=faults, label="odd prefix")
    events = await env.read(base + CH_EVENT)
    if not events & tm.EVENT_COMMIT_REJECTED or await env.read(base + CH_ACTIVE_CONFIG) != before:
        faults.append(f"rejections: EVENT {events:#x}, ACTIVE_CONFIG changed or COMMIT_REJECTED missing")

    # Rate decrease pending on one channel, and the mode change on another
    await commit_expect(env, rated, ChannelSetup(size=0, order=2, rate=8192), mm.REASON_NONE, faults=faults, label="rate 8192")
    env.source.set_rate(rated, 8192 / 65536)
    await commit_expect(env, moded, ChannelSetup(size=0, order=1, rate=8192, mode=1, acq_pilots=[10, 40, 77, 130, 160, 201, 230, 250], acq_range=4, detect_threshold=0x0800), mm.REASON_NONE, faults=faults, label="mode 1")

    # Disable with two records waiting for credits, so the old ring drains
    await wait_until(env, lambda: cycled_first[-1].last_cycle is not None, 60000, 32)
    await ClockCycles(dut.clk, 64)
    await env.disable(cycled, wait_drained=False)
    status = await env.read(channel_base(cycled) + CH_STATUS)
    if status & STATUS_ENABLED or not status & STATUS_DRAINING:
        faults.append(f"disabled channel with waiting records: STATUS {status:#x}, expected DRAINING")
    slow = ChannelSetup(size=0, order=0, rate=8192)
    fast = ChannelSetup(size=0, order=0, rate=FULL_RATE)
    if await env.read(channel_base(rated) + CH_ACTIVE_RATE) == FULL_RATE:
        await commit_expect(env, cycled, slow, mm.REASON_DRAINING, draining=True, faults=faults, label="enable while draining")
        await commit_expect(env, cycled, fast, mm.REASON_RATE, draining=True, faults=faults, label="enable over the rate")
    else:
        faults.append("testbench: the rate decrease applied before the rate check")
    await wait_until(env, lambda: rated_mark.start_cycle is not None, 60000, 32)
    await ClockCycles(dut.clk, 32)
    if await env.read(channel_base(rated) + CH_ACTIVE_RATE) != 8192:
        faults.append("rate decrease not applied at the tracking mark")
    await commit_expect(env, cycled, fast, mm.REASON_DRAINING, draining=True, faults=faults, label="enable after the decrease")

    # Credits drain the old ring, then the enable goes through and numbering restarts
    env.equalizer.release(cycled)
    await env.load_credit(cycled, 6)
    drained = await wait_until(env, lambda: not env.model.channels[cycled].expected, 20000, 32)
    await ClockCycles(dut.clk, 64)
    status = await env.read(channel_base(cycled) + CH_STATUS)
    if not drained or status & STATUS_DRAINING:
        faults.append(f"after every waiting record left STATUS {status:#x}")
    await commit_expect(env, cycled, slow, mm.REASON_NONE, faults=faults, label="enable after the drain")
    env.source.set_rate(cycled, 8192 / 65536)
    symbols(env, rng, cycled, 256, 4)

    # Mode: automatic from its next pilot, then back to host-tuned at the pilot sent after the
    # second commit, so that commit is still pending when the pilot's mark arrives
    await wait_until(env, lambda: mode_one_mark.start_cycle is not None, 60000, 32)
    await ClockCycles(dut.clk, 32)
    state = state_of(await env.read(channel_base(moded) + CH_STATUS))
    if state != tm.STATE_ACQUIRING:
        faults.append(f"MODE 1 applied at a pilot: STATE {state}, expected acquiring (1)")
    status = await commit_expect(env, moded, ChannelSetup(size=0, order=1, rate=8192), mm.REASON_NONE, faults=faults, label="mode 0")
    if not status & 1:
        faults.append(f"MODE 0 commit on an enabled channel not pending (STATUS {status:#x})")
    mode_zero_mark = moded_group()
    await wait_until(env, lambda: mode_zero_mark.start_cycle is not None, 60000, 32)
    await ClockCycles(dut.clk, 32)
    status = await env.read(channel_base(moded) + CH_STATUS)
    active = await env.read(channel_base(moded) + CH_ACTIVE_CONFIG)
    if state_of(status) != tm.STATE_HOST or status & 1 or active & 2:
        faults.append(
            f"MODE 0 applied at a pilot: STATE {state_of(status)}, PENDING {status & 1}, ACTIVE_CONFIG {active:#x}, "
            "expected host-tuned (0), not pending, MODE 0"
        )

    if not await env.drain(timeout_cycles=150000):
        faults.append("records missing")
    dut._log.info(f"channel {ordered}: {len(env.scoreboard.records[ordered])} records; channel {cycled}: {len(env.scoreboard.records[cycled])}")
    await finish_into(env, faults)
    report(env, faults)


@cocotb.test(**watchdog(60_000))
async def memory_rejection_with_pending_resizes(dut):
    """Sixteen 2,048-point channels at 30.72 Msps use the whole admitted rate and 288 granules.
    Pending resizes to 1,024 points on channels 0 and 1 take 14 granules each, so the resize of
    channel 2 finds 4 free and is rejected with MEMORY, although the active rings alone leave 32.
    Disabling channel 1 cancels its resize and returns both its rings, and channel 2 then fits.
    Every reason and FREE_GRANULES come from the model."""
    env = TopEnv(dut, seed=93)
    await env.start()
    faults = []
    large = ChannelSetup(size=3, order=1, rate=4096)
    resized = ChannelSetup(size=2, order=1, rate=4096)
    for channel in range(16):
        await commit_expect(env, channel, large, mm.REASON_NONE, faults=faults, label=f"enable {channel}")
    if env.model.free_granules() != 32 or resized.config().granules() != 14:
        faults.append("testbench: the ring sizes no longer make the case")

    # Channels 0 and 1 hold new rings, channel 2 would fit beside the active rings alone
    plan = [(0, mm.REASON_NONE), (1, mm.REASON_NONE), (2, mm.REASON_MEMORY)]
    for channel, wanted in plan:
        expected = env.model.check(channel, resized.config())
        if expected != wanted:
            faults.append(f"model gives reason {expected} for resize {channel}, the case is built for {wanted}")
        status = await commit_expect(env, channel, resized, expected, faults=faults, label=f"resize {channel}")
        if expected == mm.REASON_MEMORY and status & 1:
            faults.append("MEMORY rejection left PENDING set")
        await check_free_granules(env, faults, f"resize {channel}")
    if await env.read(REG_TOTAL_RATE) != 65536:
        faults.append("TOTAL_RATE changed by pending resizes of the same rate")
    if (await env.read(channel_base(2) + CH_ACTIVE_CONFIG) >> 2) & 3 != 3:
        faults.append("the rejected resize changed ACTIVE_CONFIG")

    # A disable cancels the pending resize, and with no symbol to drain both rings return
    await commit_expect(env, 1, ChannelSetup(enable=False), mm.REASON_NONE, faults=faults, label="disable 1")
    await ClockCycles(dut.clk, 16)
    await check_free_granules(env, faults, "disable 1")
    expected = env.model.check(2, resized.config())
    if expected != mm.REASON_NONE:
        faults.append(f"model gives reason {expected} for resize 2 after the disable, the case is built for 0")
    await commit_expect(env, 2, resized, expected, faults=faults, label="resize 2 after the disable")
    await check_free_granules(env, faults, "resize 2 after the disable")
    report(env, faults)


async def check_free_granules(env, faults, label):
    seen = await env.read(REG_FREE_GRANULES)
    if seen != env.model.free_granules():
        faults.append(f"FREE_GRANULES {seen} after {label}, model {env.model.free_granules()}")


@cocotb.test(**watchdog(120_000))
async def commit_in_cycle_of_tracking_mark(dut):
    """An order change committed while a tracking symbol's start mark is driven at edges around
    the acceptance. A mark in the cycle of the acceptance leaves the commit for the next mark."""
    faults = await commit_mark_sweep(dut, seed=94, channel=5, mark_type=mm.TYPE_TRACKING)
    for text in faults[:40]:
        dut._log.error(text)
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(400_000))
async def latency_with_background_reconfiguration(dut):
    """The latency and isolation mix at the full admitted rate while, in the background, one
    channel changes its window order at every pilot, one alternates between 512 and 256 points
    at its tracking marks, and one is disabled and enabled again. Every conforming record
    leaves within 2T + 5 us and matches the model."""
    env = TopEnv(dut, seed=95)
    rng = np.random.default_rng(95)
    await env.start()
    faults = []
    small_a, small_b, large, overdrive, withhold, reorder, resize, toggled = range(8)
    plan = {
        small_a: ChannelSetup(size=0, order=1, rate=FULL_RATE),
        small_b: ChannelSetup(size=0, order=4, rate=FULL_RATE),
        large: ChannelSetup(size=3, order=2, prefix=128, rate=FULL_RATE),
        overdrive: ChannelSetup(size=1, order=0, rate=4096),
        withhold: ChannelSetup(size=1, order=1, rate=4096),
        reorder: ChannelSetup(size=0, order=1, rate=4096),
        resize: ChannelSetup(size=1, order=2, rate=2048),
        toggled: ChannelSetup(size=0, order=3, rate=2048),
    }
    for channel, setup in plan.items():
        await env.configure(channel, setup, pace=channel != overdrive)
        exact = channel not in (overdrive, withhold)
        env.scoreboard.set_mode(channel, "exact" if exact else "subsequence", latency=exact)
        if channel == withhold:
            env.equalizer.withhold(channel)
            await env.load_credit(channel, 0)
        else:
            await env.load_credit(channel, 6)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)) if exact else 0)
    env.source.set_rate(overdrive, 4096 / 65536, overdrive=True)

    symbols(env, rng, small_a, 256, 72)
    symbols(env, rng, small_b, 256, 72)
    symbols(env, rng, large, 2048, 8, prefix=128)
    symbols(env, rng, overdrive, 512, 40)
    symbols(env, rng, withhold, 512, 8)

    async def reorder_loop():
        order = 1
        for _ in range(5):
            batch = symbols(env, rng, reorder, 256, 2)
            mark = symbols(env, rng, reorder, 256, 1, mm.TYPE_ACQUISITION)[0]
            await wait_until(env, lambda: batch[0].start_cycle is not None, 60000, 16)
            order = 3 if order == 1 else 1
            await commit_expect(env, reorder, ChannelSetup(size=0, order=order, rate=4096), mm.REASON_NONE, label="reorder")
            await wait_until(env, lambda: mark.last_cycle is not None, 60000, 16)

    async def resize_loop():
        size = 1
        for _ in range(4):
            points = mm.size_points(size)
            batch = symbols(env, rng, resize, points, 1, mm.TYPE_TRACKING) + symbols(env, rng, resize, points, 1)
            await wait_until(env, lambda: batch[-1].start_cycle is not None, 80000, 16)
            while env.model.channels[resize].expected:
                await ClockCycles(dut.clk, 64)
            size = 0 if size == 1 else 1
            await commit_expect(env, resize, ChannelSetup(size=size, order=2, rate=2048), mm.REASON_NONE, label="resize")
            await wait_until(env, lambda: batch[-1].last_cycle is not None, 80000, 16)
        symbols(env, rng, resize, mm.size_points(size), 1, mm.TYPE_TRACKING)

    async def toggle_loop():
        for _ in range(3):
            symbols(env, rng, toggled, 256, 3)
            while env.source.pending(toggled) or env.model.channels[toggled].expected:
                await ClockCycles(dut.clk, 64)
            await env.disable(toggled)
            await ClockCycles(dut.clk, 2000)
            await env.configure(toggled, plan[toggled])

    tasks = [cocotb.start_soon(loop()) for loop in (reorder_loop, resize_loop, toggle_loop)]
    for task in tasks:
        await task
    if not await env.drain(timeout_cycles=150000, channels=[small_a, small_b, large, reorder, resize, toggled]):
        faults.append("conforming channels still miss records")
    env.equalizer.release(withhold)
    await env.load_credit(withhold, 4)
    await ClockCycles(dut.clk, 20000)
    dut._log.info(f"{cycle_now()} cycles; withheld channel sent {len(env.scoreboard.records[withhold])} records, credit {await read_credit(env, withhold)}")
    await finish_into(env, faults)
    report(env, faults)
