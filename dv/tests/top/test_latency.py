"""Latency and isolation at full admitted load."""

from dataclasses import dataclass

import numpy as np

import cocotb
from cocotb.triggers import RisingEdge
from env import REG_PERF_BUSY, ChannelSetup, TopEnv, cycle_now, data_symbol, pilot_symbol, watchdog
from model import mcf_model as mm


@dataclass
class Role:
    channel: int
    size: int
    rate: int
    symbols: int
    kind: str = "conforming"
    prefix: int = 0
    order: int = 1


def rate_code(msps):
    return int(round(msps / 491.52 * 65536))


async def run_mix(env, rng, roles, drain_cycles):
    """Configure every role, queue all symbols at once (aligned starts), run until every
    conforming record is out, then release the withheld channel and drain it."""
    for role in roles:
        points = mm.size_points(role.size)
        setup = ChannelSetup(size=role.size, order=role.order, prefix=role.prefix, rate=role.rate, depth=128)
        if role.kind == "auto":
            setup.mode = 1
            setup.acq_pilots = sorted(int(p) for p in rng.choice(points, 8, replace=False))
            setup.acq_range = 4
            setup.track_pilots = sorted(int(p) for p in rng.choice(points, 4, replace=False))
        await env.configure(role.channel, setup, pace=role.kind != "overdrive")
        if role.kind == "overdrive":
            env.source.set_rate(role.channel, role.rate / 65536, overdrive=True)

        mode = {"conforming": "exact", "auto": "order", "overdrive": "subsequence", "withhold": "subsequence"}[role.kind]
        env.scoreboard.set_mode(role.channel, mode, latency=role.kind == "conforming")
        if role.kind == "withhold":
            env.equalizer.withhold(role.channel)
            await env.load_credit(role.channel, 0)
        else:
            await env.load_credit(role.channel, 6)
        if role.kind != "auto":
            frequency = 0 if mode == "subsequence" else int(rng.integers(1, 2**32))
            await env.set_frequency(role.channel, frequency)

    for role in roles:
        points = mm.size_points(role.size)
        for _ in range(role.symbols):
            if role.kind == "auto":
                samples, _ = pilot_symbol(rng, points, 8, peak=20000)
                env.source.send_symbol(role.channel, samples, mm.TYPE_ACQUISITION, role.prefix)
            else:
                env.source.send_symbol(role.channel, data_symbol(rng, points, peak=int(rng.integers(3000, 30000))), mm.TYPE_DATA, role.prefix)

    conforming = [r.channel for r in roles if r.kind == "conforming"]
    # A shortfall is reported by finish() with every other fault
    if not await env.drain(timeout_cycles=drain_cycles, channels=conforming):
        env.log.error("conforming channels still miss records at the drain timeout")
    for role in roles:
        if role.kind == "auto":
            sent = len(env.model.channels[role.channel].sent)
            if not await env.wait_records(role.channel, sent, 80000):
                env.log.error(f"auto channel {role.channel}: records missing")

    for role in roles:
        if role.kind == "withhold":
            env.equalizer.release(role.channel)
            await env.load_credit(role.channel, 4)
    await env.cycles(20000)
    for role in roles:
        if role.kind in ("withhold", "overdrive"):
            records = len(env.scoreboard.records[role.channel])
            env.log.info(f"channel {role.channel} ({role.kind}): {records} records of {role.symbols} symbols")
    await env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def small_channels_beside_large(dut):
    """Three 256-point channels at 122.88 Msps without prefix beside 2,048-point channels."""
    env = TopEnv(dut, seed=31)
    rng = np.random.default_rng(31)
    await env.start()
    roles = [
        Role(0, 0, rate_code(122.88), 64),
        Role(1, 0, rate_code(122.88), 64, order=0),
        Role(2, 0, rate_code(122.88), 64, order=4),
        Role(3, 3, rate_code(30.72), 2, prefix=256, order=2),
        Role(4, 3, rate_code(30.72), 2, kind="auto"),
        Role(5, 1, rate_code(7.68), 60, kind="overdrive"),
        Role(6, 1, rate_code(7.68) * 2, 12, kind="withhold"),
        Role(7, 0, rate_code(7.68) * 2, 24, kind="auto"),
    ]
    await run_mix(env, rng, roles, 200000)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def sixteen_aligned_large(dut):
    """16 aligned 2,048-point channels at 30.72 Msps, two of them acquiring."""
    env = TopEnv(dut, seed=32)
    rng = np.random.default_rng(32)
    await env.start()
    roles = [Role(c, 3, rate_code(30.72), 2, prefix=128, order=c % 5) for c in range(12)]
    roles += [
        Role(12, 3, rate_code(30.72), 2, kind="auto", prefix=128),
        Role(13, 3, rate_code(30.72), 2, kind="auto", prefix=128),
        Role(14, 3, rate_code(30.72), 2, kind="withhold", prefix=128),
        Role(15, 3, rate_code(30.72), 4, kind="overdrive", prefix=128),
    ]
    await run_mix(env, rng, roles, 150000)


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def slow_large_with_fast_small(dut):
    """13 2,048-point channels at 7.68 Msps with 3 256-point channels at 122.88 Msps."""
    env = TopEnv(dut, seed=33)
    rng = np.random.default_rng(33)
    await env.start()
    roles = [Role(c, 0, rate_code(122.88), 128, order=c) for c in range(3)]
    roles += [Role(c, 3, rate_code(7.68), 1, order=c % 5) for c in range(3, 12)]
    roles += [
        Role(12, 3, rate_code(7.68), 1, kind="auto"),
        Role(13, 3, rate_code(7.68), 1, kind="auto"),
        Role(14, 3, rate_code(7.68), 1, kind="withhold"),
        Role(15, 3, rate_code(7.68), 2, kind="overdrive"),
    ]
    await run_mix(env, rng, roles, 200000)


# Channels of the waiting-pair case, all host-tuned at 122.88 Msps. Two 2,048-point channels
# take turns, so that a large job starts about every 4,096 cycles.
SMALL, MIDDLE, LARGE_EVEN, LARGE_ODD = 0, 1, 2, 3
SIZES = {SMALL: 0, MIDDLE: 1, LARGE_EVEN: 3, LARGE_ODD: 3}
ORDERS = {SMALL: 1, MIDDLE: 0, LARGE_EVEN: 2, LARGE_ODD: 4}
FULL_RATE = 16384
BEAT_CYCLES = 8
LARGE_PERIOD = 1024 * BEAT_CYCLES

# Last beats after the round's large last beat. The first small symbol ends a few dozen cycles
# into the large job's feed, and the 512-point competitor ends during that feed with a later
# deadline. The odd large channel runs 4 cycles off half a period, so that no two channels
# have their beats due in the same cycle.
ODD_SHIFT = LARGE_PERIOD // 2 + 4
FIRST_OFFSET = 65
MIDDLE_OFFSET = 122

# The second small symbol opens with a burst of 40 beats, one per cycle, paid from the tokens
# that the bucket saved (DEPTH 128), and its last beat is held to the round's offset. Round by
# round the offset walks across the cycle in which the first small job starts.
BURST_BEATS = 40
SECOND_OFFSETS = range(1024, 1041)

# Figures of the latency budget: a record is ready 10 cycles after its last sample, and a job
# reads the input memory for 6 cycles before the FFT takes its first word
INGRESS_TO_READY = 10
MEMORY_READ = 6
LARGE_JOB_CYCLES = 1024
SMALL_JOB_CYCLES = 128

# A read returns the registers of its sample cycle, two cycles before RVALID rises
SAMPLE_LEAD = 2

# The rounds must put the second record's readiness on every cycle this close to the first
# small job's start
START_MARGIN = 4


def symbol_span(points):
    """Cycles from the start-mark beat to the last beat of a symbol paced at the full rate."""
    return (points // 2 - 1) * BEAT_CYCLES


async def to_cycle(env, cycle):
    if cycle > cycle_now():
        await env.cycles(cycle - cycle_now())


async def shape_second(env, first, large, offset):
    """Send the second small symbol's first beats one per cycle once the first symbol is out,
    the others at the full rate, and its last beat offset cycles after the large symbol's."""
    source = env.source
    while first.last_cycle is None:
        await env.cycles(1)
    source.set_rate(SMALL, 2.0)
    while source.pending(SMALL) > 128 - BURST_BEATS:
        await env.cycles(1)
    source.set_rate(SMALL, FULL_RATE / 65536)
    while source.pending(SMALL) > 1:
        await env.cycles(1 if source.pending(SMALL) < 4 else 4)
    source.streams[SMALL].next_due = float(large.last_cycle + offset)


async def rise_cycle(signal):
    await RisingEdge(signal)
    return cycle_now()


async def large_feed_start(env, until):
    """Cycle of the large job's first FFT word, from PERF_BUSY read back to back until the given
    cycle. A read sampled in cycle s that shows v words of the job puts the first one in s - v.
    Returns None if no read fell inside the feed or two reads disagree."""
    baseline = None
    starts = set()
    while cycle_now() < until:
        rise = cocotb.start_soon(rise_cycle(env.dut.s_axil_rvalid))
        value = await env.read(REG_PERF_BUSY)
        sample = await rise - SAMPLE_LEAD
        if baseline is None:
            baseline = value
        elif 0 < value - baseline < LARGE_JOB_CYCLES:
            starts.add(sample - (value - baseline))
    return starts.pop() if len(starts) == 1 else None


@cocotb.test(**watchdog(200_000))
async def small_pair_behind_large_job(dut):
    """A 256-point channel without prefix has two records waiting behind a 2,048-point job that
    started just before the first of them was complete. Both hold the earliest deadline, so they
    start back to back after the large job and ahead of a 512-point competitor. Round by round
    the second record becomes ready at a different cycle around the first one's start."""
    env = TopEnv(dut, seed=34)
    rng = np.random.default_rng(34)
    await env.start()
    for channel, size in SIZES.items():
        await env.configure(channel, ChannelSetup(size=size, order=ORDERS[channel], rate=FULL_RATE, depth=128))
        env.scoreboard.set_mode(channel, "exact", latency=True)
        await env.load_credit(channel, 8)
        await env.set_frequency(channel, int(rng.integers(1, 2**32)))

    def symbol(channel):
        points = mm.size_points(SIZES[channel])
        return env.source.send_symbol(channel, data_symbol(rng, points, peak=int(rng.integers(4000, 30000))))

    # Large symbols back to back on both channels, the odd channel half a period behind
    rounds = len(SECOND_OFFSETS)
    base = cycle_now() + 64 + symbol_span(2048)
    await to_cycle(env, base - symbol_span(2048))
    large = {LARGE_EVEN: [symbol(LARGE_EVEN) for _ in range((rounds + 1) // 2)]}
    await to_cycle(env, base - symbol_span(2048) + ODD_SHIFT)
    large[LARGE_ODD] = [symbol(LARGE_ODD) for _ in range(rounds // 2)]

    faults = []
    expected_order = []
    readiness = []
    for index, offset in enumerate(SECOND_OFFSETS):
        channel = (LARGE_EVEN, LARGE_ODD)[index % 2]
        large_symbol = large[channel][index // 2]
        large_last = base + LARGE_PERIOD * (index // 2) + ODD_SHIFT * (index % 2)
        expected_order += [(channel, index // 2), (SMALL, 2 * index), (SMALL, 2 * index + 1), (MIDDLE, index)]
        await to_cycle(env, large_last + MIDDLE_OFFSET - symbol_span(512))
        symbol(MIDDLE)
        await to_cycle(env, large_last + FIRST_OFFSET - symbol_span(256))
        first = symbol(SMALL)
        second = symbol(SMALL)
        cocotb.start_soon(shape_second(env, first, large_symbol, offset))
        await to_cycle(env, large_last - 16)
        feed = await large_feed_start(env, large_last + 80)
        while second.last_cycle is None:
            await env.cycles(16)

        # Beats are stamped one cycle after the cycle that the specification gives them
        tag = f"round {index}"
        if feed is None:
            faults.append(f"{tag}: the large job's first word was not found from PERF_BUSY")
            continue
        large_end = large_symbol.last_cycle - 1
        first_ready = first.last_cycle - 1 + INGRESS_TO_READY
        second_ready = second.last_cycle - 1 + INGRESS_TO_READY
        first_start = feed + LARGE_JOB_CYCLES - MEMORY_READ
        if feed >= first.last_cycle - 1:
            faults.append(f"{tag}: the large job took its first word {feed - large_end} cycles after its last beat, "
                          f"not before the first small symbol ended {first.last_cycle - 1 - large_end} cycles after it")
        readiness.append(second_ready - first_start)
        env.log.info(
            f"{tag}: large job's first word {feed - large_end} cycles after its last beat, small symbols ended "
            f"{first.last_cycle - 1 - large_end} and {second.last_cycle - 1 - large_end} cycles after it, second "
            f"record ready {second_ready - first_start} cycles after the first job's start, waits of "
            f"{first_start - first_ready} and {first_start + SMALL_JOB_CYCLES - second_ready} cycles"
        )

    if not await env.drain(timeout_cycles=20000):
        env.log.error("records still missing at the drain timeout")

    # The second record became ready on every cycle around the first small job's start
    for step in range(-START_MARGIN, START_MARGIN + 1):
        if step not in readiness:
            faults.append(f"no round had the second record ready {step} cycles after the first job's start")

    # Earliest deadline first without preemption gives this output order
    order = [(record.channel, record.symbol) for record in env.monitor.records]
    if order != expected_order:
        index = next((i for i, pair in enumerate(zip(order, expected_order)) if pair[0] != pair[1]),
                     min(len(order), len(expected_order)))
        faults.append(f"output order from record {index}: {order[index:index + 4]}, "
                      f"expected {expected_order[index:index + 4]}")

    busy = await env.read(REG_PERF_BUSY)
    feed_words = sum(record.points // 2 for record in env.monitor.records)
    if busy != feed_words:
        faults.append(f"PERF_BUSY {busy}, feed words of the records sent {feed_words}")
    for fault in faults:
        env.log.error(fault)
    await env.finish()
    assert not faults, faults[0]
