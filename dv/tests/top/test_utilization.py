"""FFT utilization while jobs are ready, from PERF_BUSY and PERF_READY, over random size sequences."""

import numpy as np

import cocotb
from env import REG_CONTROL, REG_PERF_BUSY, REG_PERF_READY, ChannelSetup, TopEnv, data_symbol
from model import mcf_model as mm

UTILIZATION_LIMIT = 0.95
PERF_CLEAR = 1 << 1


async def measure(env, label, expected_busy):
    busy = await env.read(REG_PERF_BUSY)
    ready = await env.read(REG_PERF_READY)
    ratio = busy / ready if ready else 0.0
    env.log.info(f"{label}: PERF_BUSY {busy}, PERF_READY {ready}, utilization {100 * ratio:.2f}%")
    assert busy == expected_busy, f"{label}: PERF_BUSY {busy}, feed words of the records sent {expected_busy}"
    assert ratio >= UTILIZATION_LIMIT, f"{label}: utilization {100 * ratio:.2f}% below {100 * UTILIZATION_LIMIT:.0f}%"


def feed_words(env, since):
    return sum(record.points // 2 for record in env.monitor.records[since:])


async def setup_channels(env, rng, count, sizes):
    chosen = []
    for channel in range(count):
        size = int(rng.choice(sizes))
        points = mm.size_points(size)
        prefix = int(rng.integers(0, points // 8 + 1)) * 2
        await env.configure(channel, ChannelSetup(size=size, order=int(rng.integers(0, 5)), prefix=prefix, rate=65536 // count, depth=128))
        await env.set_frequency(channel, int(rng.integers(0, 2**32)))
        chosen.append((channel, points, prefix))
    return chosen


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def utilization_full_load(dut):
    """Eight channels of random sizes at the full admitted rate, random start offsets."""
    env = TopEnv(dut, seed=41)
    rng = np.random.default_rng(41)
    await env.start()
    channels = await setup_channels(env, rng, 8, [0, 0, 0, 1, 1, 1, 2, 3])
    for channel, _, _ in channels:
        await env.load_credit(channel, 8)
    await env.write(REG_CONTROL, PERF_CLEAR)
    since = len(env.monitor.records)
    for channel, points, prefix in channels:
        env.source.send_beats(channel, rng.integers(0, 2**63, int(rng.integers(0, 300))))
        cycles_per_symbol = (points + prefix) * 8
        for _ in range(max(2, 40000 // cycles_per_symbol)):
            env.source.send_symbol(channel, data_symbol(rng, points, peak=20000), mm.TYPE_DATA, prefix)
    assert await env.drain(timeout_cycles=150000)
    await env.cycles(200)
    await measure(env, "full load", feed_words(env, since))
    await env.finish()


@cocotb.test(timeout_time=3, timeout_unit="ms")  # cycle watchdog
async def utilization_backlog(dut):
    """Credits held while random-size symbols queue up, then released at once."""
    env = TopEnv(dut, seed=42)
    rng = np.random.default_rng(42)
    await env.start()
    channels = await setup_channels(env, rng, 8, [0, 0, 1, 1, 2, 3])
    for channel, points, prefix in channels:
        for _ in range(3):
            env.source.send_symbol(channel, data_symbol(rng, points, peak=20000), mm.TYPE_DATA, prefix)
    while env.source.pending():
        await env.cycles(64)
    await env.cycles(100)
    await env.write(REG_CONTROL, PERF_CLEAR)
    since = len(env.monitor.records)
    order = rng.permutation(len(channels))
    for index in order:
        await env.load_credit(channels[index][0], 3)
    assert await env.drain(timeout_cycles=60000)
    await env.cycles(200)
    await measure(env, "backlog", feed_words(env, since))
    await env.finish()
