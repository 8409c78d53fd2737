"""Isolation cases of the scheduling, credit and retention rules: credit stalls, buffer skips and resets."""

import random

import numpy as np

import cocotb
from cocotb.triggers import ClockCycles, ReadOnly, RisingEdge

from env import (
    CH_CREDIT,
    CH_STATUS,
    REG_PERF_BUSY,
    ChannelSetup,
    TopEnv,
    channel_base,
    cycle_now,
    data_symbol,
    pilot_symbol,
    to_samples,
    watchdog,
)
from model import mcf_model as mm

FULL_RATE = 16384
STATE_ACQUIRE = 1


async def wait_until(env, condition, timeout, step=16):
    """Poll condition every step cycles; returns False if timeout cycles pass first."""
    start = cycle_now()
    while not condition():
        if cycle_now() - start > timeout:
            return False
        await ClockCycles(env.dut.clk, step)
    return True


async def read_credit(env, channel):
    return (await env.read(channel_base(channel) + CH_CREDIT)) & 0xFF


@cocotb.test(**watchdog(400_000))
async def test_credit_return_after_stall(dut):
    """A 2,048-point channel's equalizer withholds credits for longer than E, then returns three
    at once just as a 256-point channel's symbol becomes ready. The floor keeps the stalled
    backlog behind the small channel, so every small record meets 2P + 5 us."""
    env = TopEnv(dut, seed=61)
    rng = np.random.default_rng(61)
    await env.start()
    stalled, small = 0, 1

    await env.configure(stalled, ChannelSetup(size=3, order=1, rate=FULL_RATE, depth=128))
    await env.configure(small, ChannelSetup(size=0, order=2, rate=FULL_RATE, depth=128))
    env.scoreboard.set_mode(stalled, "subsequence")
    env.scoreboard.set_mode(small, "exact", latency=True)
    env.equalizer.withhold(stalled)
    await env.load_credit(stalled, 3)
    await env.load_credit(small, 6)
    await env.set_frequency(stalled, 0)
    await env.set_frequency(small, int(rng.integers(1, 2**32)))

    # Both channels send for the whole test
    large_symbols = [
        env.source.send_symbol(stalled, data_symbol(rng, 2048, peak=int(rng.integers(4000, 30000))))
        for _ in range(16)
    ]
    small_symbols = [
        env.source.send_symbol(small, data_symbol(rng, 256, peak=int(rng.integers(4000, 30000))))
        for _ in range(128)
    ]

    faults = []
    releases = []
    for offset in (0, 8, 16):
        # The stall lasts until the oldest waiting record is more than E past its last sample
        zero_since = None
        while zero_since is None:
            if await read_credit(env, stalled) == 0:
                zero_since = cycle_now()
            else:
                await ClockCycles(dut.clk, 128)
        # Every symbol so far fits the ring, so the head is the first symbol beyond the credits given
        head = large_symbols[3 * (len(releases) + 1)]
        while head.last_cycle is None:
            await ClockCycles(dut.clk, 64)
        period = head.last_cycle - head.start_cycle
        await ClockCycles(dut.clk, head.last_cycle + mm.deadline_slack(period) + 1000 - cycle_now())
        if await read_credit(env, stalled) != 0:
            faults.append(f"credit of channel {stalled} left zero during the stall")
        waiting = sum(1 for s in large_symbols if s.last_cycle is not None) - len(env.scoreboard.records[stalled])

        # Three credits arrive offset cycles after the last beat of the next small symbol
        target = next(s for s in small_symbols if s.last_cycle is None)
        while target.last_cycle is None:
            await RisingEdge(dut.clk)
        await ClockCycles(dut.clk, offset)
        before = len(env.scoreboard.records[stalled])
        env.equalizer.held[stalled] += 3
        env.equalizer.owed[stalled] -= 3
        env.credits.send(stalled, 3)
        releases.append((cycle_now(), target, cycle_now() - zero_since, waiting, cycle_now() - head.last_cycle))

        # The backlog and the next symbol use the three credits
        if not await wait_until(env, lambda: len(env.scoreboard.records[stalled]) >= before + 3, 2 * period):
            faults.append(
                f"release at cycle {releases[-1][0]}: {len(env.scoreboard.records[stalled]) - before} "
                f"records of channel {stalled} within {2 * period} cycles of three credits"
            )

    for cycle, target, stall, waiting, age in releases:
        dut._log.info(
            f"three credits at cycle {cycle}, {cycle - target.last_cycle} cycles after a small symbol's last beat, "
            f"{stall}-cycle stall, oldest large symbol {age} cycles old, about {waiting} waiting"
        )

    # Let the stalled channel drain once the traffic is over
    assert await wait_until(env, lambda: env.source.pending() == 0, 200_000, 256)
    env.equalizer.release(stalled)
    if not await env.drain(timeout_cycles=20000, channels=[small]):
        faults.append(f"channel {small} misses records at the end")
    await ClockCycles(dut.clk, 20000)
    small_records = env.scoreboard.records[small]
    for _, target, _, _, _ in releases:
        index = next(i for i, symbol in enumerate(small_symbols) if symbol is target)
        if index < len(small_records):
            latency = small_records[index].last_cycle - target.last_cycle
            dut._log.info(f"small symbol {index}, ready as the credits came back, left {latency} cycles after its last beat")
    records = len(env.scoreboard.records[stalled])
    framed = len(env.model.channels[stalled].sent)
    dut._log.info(f"channel {stalled}: {records} records of {framed} framed symbols")
    if records < 3 * len(releases) + 3:
        faults.append(f"channel {stalled}: only {records} records")
    for text in faults:
        dut._log.error(text)
    await env.finish()
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


def predicted_skips(channels, buffers, periods):
    """ACQ_SKIPPED per channel after each period, from the retention rules of the specification.

    Every channel stays acquiring, so it asks for a buffer at each acquisition pilot. Pilots are
    started in channel order, a skipped channel is queued by age and leaves the queue when a
    buffer is reserved for it, a free buffer goes only to the oldest queued channel while the
    queue is not empty, and each buffer is freed after its Q = 1 pass, in the order the buffers
    were granted, before the next period's pilots.
    """
    free = set(range(buffers))
    reserved = {}
    queue = []
    skips = [0] * channels
    history = []
    for _ in range(periods):
        granted = []
        for channel in range(channels):
            mine = [buffer for buffer, owner in reserved.items() if owner == channel]
            if mine:
                del reserved[mine[0]]
                granted.append(mine[0])
            elif free and (not queue or queue[0] == channel):
                buffer = min(free)
                free.remove(buffer)
                granted.append(buffer)
                if queue:
                    queue.pop(0)
            else:
                skips[channel] += 1
                if channel not in queue:
                    queue.append(channel)
        for buffer in granted:
            if queue:
                reserved[buffer] = queue.pop(0)
            else:
                free.add(buffer)
        history.append(list(skips))
    return history


@cocotb.test(**watchdog(300_000))
async def test_skipped_channel_gets_buffer(dut):
    """Five acquiring 2,048-point channels share four retention buffers. Channel 4's pilot always
    ends last, so without the reservation it would find every buffer taken in every period."""
    env = TopEnv(dut, seed=62)
    rng = np.random.default_rng(62)
    await env.start()
    channels = 5
    periods = 6
    last = channels - 1
    rate = 8192

    for channel in range(channels):
        setup = ChannelSetup(size=3, order=1, rate=rate, depth=128, mode=1)
        setup.acq_pilots = sorted(int(p) for p in rng.choice(2048, 8, replace=False))
        setup.acq_range = 4
        await env.configure(channel, setup)
        env.scoreboard.set_mode(channel, "order")
        await env.load_credit(channel, 6)

    # Same pilot period everywhere; beats due together go out lower channel first
    for _ in range(periods):
        for channel in range(channels):
            if channel == last:
                samples, _ = pilot_symbol(rng, 2048, 8)
            else:
                noise = rng.normal(size=2048) + 1j * rng.normal(size=2048)
                samples = to_samples(noise, 3000)
            env.source.send_symbol(channel, samples, mm.TYPE_ACQUISITION)

    expected = predicted_skips(channels, 4, periods)
    faults = []
    for period in range(periods):
        for channel in range(channels):
            if not await env.wait_records(channel, period + 1, 40000):
                faults.append(f"period {period}: channel {channel} has no record")
        seen = [await env.counter(channel, mm.ACQ_SKIPPED) for channel in range(channels)]
        dut._log.info(f"period {period}: ACQ_SKIPPED {seen}, expected {expected[period]}")
        if seen != expected[period]:
            faults.append(f"period {period}: ACQ_SKIPPED {seen}, expected {expected[period]}")
    skipped = await env.counter(last, mm.ACQ_SKIPPED)
    if skipped >= periods:
        faults.append(f"channel {last} skipped in every one of {periods} periods")

    for channel in range(channels):
        status = await env.read(channel_base(channel) + CH_STATUS)
        if (status >> 6) & 3 != STATE_ACQUIRE:
            faults.append(f"channel {channel}: STATE {(status >> 6) & 3}, expected acquiring (1)")
        aborted = await env.counter(channel, mm.ACQ_ABORTED)
        if aborted:
            faults.append(f"channel {channel}: ACQ_ABORTED {aborted} without any abort")
    for text in faults:
        dut._log.error(text)
    await env.finish()
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


class SlotEqualizer:
    """Equalizer with a fixed number of record slots per channel.

    A record takes a slot, which frees after a processing delay and sends one credit back. While
    paused the freed slots are only counted. A record cut by a reset never reaches it.
    """

    def __init__(self, credit_source, slots, delay, seed):
        self.credit_source = credit_source
        self.slots = dict(slots)
        self.occupied = {channel: 0 for channel in slots}
        self.owed = {channel: 0 for channel in slots}
        self.finishing = []
        self.delay = delay
        self.rng = random.Random(seed)
        self.paused = False
        self.errors = []

    def reset(self):
        for channel in self.slots:
            self.occupied[channel] = 0
            self.owed[channel] = 0
        self.finishing = []

    def grant(self, channel, count):
        pass

    def free_slots(self, channel):
        """Slots not holding a record, whether or not their credit went back yet."""
        return self.slots[channel] - self.occupied[channel]

    def on_record(self, record):
        channel = record.channel
        if channel not in self.slots:
            self.errors.append(f"record of unmanaged channel {channel}")
            return
        self.occupied[channel] += 1
        if self.occupied[channel] > self.slots[channel]:
            self.errors.append(f"channel {channel} symbol {record.symbol}: record arrived with every slot full")
        self.finishing.append((cycle_now() + self.rng.randint(*self.delay), channel))
        self.finishing.sort()

    async def run(self, clk):
        while True:
            await RisingEdge(clk)
            now = cycle_now()
            while self.finishing and self.finishing[0][0] <= now:
                _, channel = self.finishing.pop(0)
                self.occupied[channel] -= 1
                self.owed[channel] += 1
            if self.paused:
                continue
            for channel, count in self.owed.items():
                if count:
                    self.owed[channel] = 0
                    self.credit_source.send(channel, count)


@cocotb.test(**watchdog(200_000))
async def test_credit_load_after_reset(dut):
    """The block alone is reset while its equalizer holds records and owes credits. The host
    loads the equalizer's free slot count into CREDIT before the enable, and the channel's
    records flow again, one per accepted symbol."""
    env = TopEnv(dut, seed=63)
    rng = np.random.default_rng(63)
    channel = 3
    slots = 3
    equalizer = SlotEqualizer(env.credits, {channel: slots}, (1500, 2200), 63)
    env.equalizer = equalizer
    await env.start()

    setup = ChannelSetup(size=0, order=1, rate=FULL_RATE, depth=128)
    await env.configure(channel, setup, credits=slots)
    await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    for _ in range(14):
        env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))

    # Reset while a record is half sent and the equalizer still processes earlier ones
    def mid_record():
        return len(env.monitor.records) >= 5 and len(env.monitor.beats) >= 8 and equalizer.occupied[channel] > 0

    assert await wait_until(env, mid_record, 60000, 1), "no record in mid-transfer to reset on"
    before = len(env.monitor.records)
    equalizer.paused = True
    occupied = equalizer.occupied[channel]
    await env.reset(12, equalizer_too=False)

    # The equalizer sends nothing more until the host has loaded its count
    assert await wait_until(env, lambda: not env.credits.busy(), 100, 1)
    free = equalizer.free_slots(channel)
    folded = equalizer.owed[channel]
    dut._log.info(f"reset with {occupied} slots occupied, {before} records before it; loading {free} credits")
    await env.write(channel_base(channel) + CH_CREDIT, free)
    env.model.credit_load(channel, free)
    faults = []
    seen = await read_credit(env, channel)
    if seen != free:
        faults.append(f"CREDIT reads {seen} after a load of {free}")
    equalizer.owed[channel] -= folded
    equalizer.paused = False

    await env.configure(channel, setup)
    await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    symbols = 12
    for _ in range(symbols):
        env.source.send_symbol(channel, data_symbol(rng, 256, peak=int(rng.integers(3000, 30000))))
    if not await env.drain(timeout_cycles=60000):
        faults.append("records missing after the reset")
    await wait_until(env, lambda: equalizer.occupied[channel] == 0 and not env.credits.busy(), 10000)
    await ClockCycles(dut.clk, 64)

    records = len(env.scoreboard.records[channel])
    accepted = await env.counter(channel, mm.SYMBOL_ACCEPTED)
    if records != symbols or accepted != symbols:
        faults.append(f"after the reset: {symbols} symbols sent, SYMBOL_ACCEPTED {accepted}, {records} records")
    final = await read_credit(env, channel)
    if final != slots:
        faults.append(f"CREDIT {final} with every slot free again, expected {slots}")
    faults += equalizer.errors
    for text in faults:
        dut._log.error(text)
    await env.finish()
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"


@cocotb.test(**watchdog(300_000))
async def test_reset_record_path(dut):
    """Reset with a record half sent and jobs in the FFT, then new sizes and orders: only the new
    records come out, and each one is right."""
    env = TopEnv(dut, seed=64)
    rng = np.random.default_rng(64)
    await env.start()
    env.monitor.ready_probability = 0.3

    before = {
        0: ChannelSetup(size=3, order=2, prefix=128, rate=FULL_RATE, depth=128),
        1: ChannelSetup(size=0, order=0, rate=FULL_RATE, depth=128),
        2: ChannelSetup(size=1, order=4, prefix=32, rate=8192, depth=128),
    }
    small_symbols = []
    for channel, setup in before.items():
        await env.configure(channel, setup, credits=8)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    for channel, setup in before.items():
        points = mm.size_points(setup.size)
        for _ in range(24 if points == 256 else 4):
            symbol = env.source.send_symbol(channel, data_symbol(rng, points), mm.TYPE_DATA, setup.prefix)
            if channel == 1:
                small_symbols.append(symbol)

    # A small job went into the FFT a few hundred cycles ago and a record is half sent
    def busy_moment():
        now = cycle_now()
        recent = any(s.last_cycle is not None and 150 <= now - s.last_cycle <= 600 for s in small_symbols)
        return recent and len(env.monitor.beats) >= 4 and len(env.monitor.records) >= 3

    # PERF_BUSY rising over two reads shows the FFT taking input words just before the reset
    found = False
    start = cycle_now()
    while not found and cycle_now() - start < 80000:
        if not await wait_until(env, busy_moment, 80000, 1):
            break
        first_busy = await env.read(REG_PERF_BUSY)
        second_busy = await env.read(REG_PERF_BUSY)
        found = second_busy > first_busy and len(env.monitor.beats) >= 4
        if not found:
            await ClockCycles(dut.clk, 100)
    assert found, "testbench: no moment with a record half sent and the FFT busy"
    old_records = len(env.monitor.records)
    outstanding = sum(len(env.model.channels[c].expected) for c in before)
    dut._log.info(f"reset at cycle {cycle_now()}: {old_records} records out, {outstanding} accepted symbols without a record, {len(env.monitor.beats)} beats of a record sent")
    await env.reset(12)

    # With every channel disabled nothing may leave
    quiet = 5000
    valid_cycles = 0
    for _ in range(quiet):
        await ReadOnly()
        valid_cycles += int(dut.m_axis_tvalid.value)
        await RisingEdge(dut.clk)
    faults = []
    if valid_cycles or len(env.monitor.records) != old_records:
        faults.append(f"m_axis valid in {valid_cycles} of {quiet} cycles after the reset, {len(env.monitor.records) - old_records} records")
    for channel in before:
        sent = await env.counter(channel, mm.RECORD_SENT)
        if sent:
            faults.append(f"channel {channel}: RECORD_SENT {sent} after the reset")

    # New sizes and orders on the same channels
    env.monitor.ready_probability = 0.6
    after = {
        0: ChannelSetup(size=0, order=3, rate=FULL_RATE, depth=128),
        1: ChannelSetup(size=3, order=1, prefix=256, rate=FULL_RATE, depth=128),
        2: ChannelSetup(size=1, order=2, rate=8192, depth=128),
    }
    for channel, setup in after.items():
        await env.configure(channel, setup, credits=4)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))
    for channel, setup in after.items():
        points = mm.size_points(setup.size)
        for _ in range(8 if points == 256 else 2):
            env.source.send_symbol(channel, data_symbol(rng, points), mm.TYPE_DATA, setup.prefix)
    if not await env.drain(timeout_cycles=80000):
        faults.append("records missing after the reset")
    new_records = env.monitor.records[old_records:]
    for record in new_records:
        if record.points != mm.size_points(after[record.channel].size):
            faults.append(f"channel {record.channel} record {record.symbol}: {record.points} bins after the reset")
    dut._log.info(f"{len(new_records)} records after the reset")
    for text in faults:
        dut._log.error(text)
    await env.finish()
    assert not faults, f"{len(faults)} faults, first: {faults[0]}"
